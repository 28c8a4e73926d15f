# ============================================================================
# test_issue.py : burst issue unit tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Timer, FallingEdge, ReadOnly, RisingEdge

from issue_env import (BG_CHECKER, BG_COLSTR, BG_KEYED, BG_ROWSTR, BG_SOLID, IssueEnv,
                       Program, pack_phys)

SEED = 0x0123_4567_89AB_CDEF
BG_WORD = 0xA5_F00F_3C3C_5AA5_0FF0

# Streaming target of the requirements
STREAM_TARGET = 0.9


# ============================================================================
# Helpers
# ============================================================================
async def start(dut, rng, log):
    # Reset and idle inputs settle before the first clock edge, so no check
    # sees the random start state with reset released
    dut.clk.value = 0
    dut.rst_n.value = 0
    dut.seed.value = SEED
    dut.bg_word.value = BG_WORD
    dut.halt.value = 0
    for name in ("step_phys", "step_addr", "step_ops", "step_op_count", "step_background",
                 "step_element", "step_iteration", "step_fence", "step_row_order",
                 "r_id", "r_data", "r_check", "r_resp", "r_last", "b_id", "b_resp",
                 "step_valid", "ar_ready", "aw_ready", "w_ready", "r_valid", "b_valid"):
        getattr(dut, name).value = 0
    await Timer(1, "ns")
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


def make_env(dut, program, rng):
    program.finish()
    env = IssueEnv(dut, program, SEED, BG_WORD, rng, dut._log)
    env.idle_inputs()
    return env


def op_list(text):
    """'r0 w1 r1' to (write, invert) pairs."""
    return [(item[0] == "w", item[1] == "1") for item in text.split()]


def row_walk(rows, columns, bank_groups=1, banks=1, down=False):
    """Column fastest, then bank group, bank and row."""
    addresses = [pack_phys(0, bank_group, bank, row, col)
                 for row in rows for bank in range(banks)
                 for bank_group in range(bank_groups) for col in columns]
    return addresses[::-1] if down else addresses


def finish(env):
    env.final_checks()
    assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"


def rate(times):
    if len(times) < 2:
        return 0.0
    return (len(times) - 1) / (times[-1] - times[0])


# ============================================================================
# Random op lists
# ============================================================================
@cocotb.test()
async def test_random_ops(dut):
    """Random elements under reordering, backpressure and error responses."""
    rng = random.Random(101)
    await start(dut, rng, dut._log)
    space = row_walk(range(4), range(8), bank_groups=2, banks=2)
    program = Program()
    program.add_pass(list(space), op_list("w0"), BG_SOLID)
    for _ in range(10):
        count = rng.randint(1, 6)
        ops = [(rng.random() < 0.5, rng.random() < 0.5) for _ in range(count)]
        chosen = rng.sample(space, rng.randint(8, len(space)))
        background = rng.choice((BG_SOLID, BG_CHECKER, BG_ROWSTR, BG_COLSTR, BG_KEYED))
        program.add_pass(chosen, ops, background)
    env = make_env(dut, program, rng)
    env.reorder = True
    env.step_rate = 0.8
    env.ar_rate = 0.7
    env.aw_rate = 0.6
    env.w_rate = 0.7
    env.r_rate = 0.8
    env.b_rate = 0.7
    env.read_latency = (4, 60)
    env.write_latency = (2, 40)
    env.error_rate = 0.03
    assert await env.run(40000), "did not finish"
    dut._log.info("%d steps, %d reads, %d writes in %d cycles", len(program.steps),
                  len(env.ar_times), len(env.aw_times), env.cycle)
    finish(env)


# ============================================================================
# Element fence
# ============================================================================
async def fence_case(dut, addresses):
    rng = random.Random(202)
    await start(dut, rng, dut._log)
    program = Program()
    program.add_pass(addresses, op_list("w0"), BG_CHECKER)
    up = program.add_pass(addresses, op_list("r0 w1"), BG_CHECKER)
    program.add_pass(addresses[::-1], op_list("r1 w0"), BG_CHECKER)
    program.add_pass(addresses, op_list("r0"), BG_CHECKER)
    env = make_env(dut, program, rng)
    env.reorder = True
    env.read_latency = (10, 40)
    env.write_latency = (5, 30)

    # AWREADY low for 200 cycles from the last step of the up pass
    def block(step):
        if step is up[-1]:
            env.aw_block_until = env.cycle + 200

    env.on_step_sent = block
    assert await env.run(20000), "did not finish"
    dut._log.info("%d addresses done in %d cycles", len(addresses), env.cycle)
    finish(env)


@cocotb.test()
async def test_fence_small_range(dut):
    """r0,w1 then r1,w0 over eight addresses with AWREADY low at the boundary."""
    await fence_case(dut, row_walk(range(2), range(4)))


@cocotb.test()
async def test_fence_one_address(dut):
    """The same March over a one-address range."""
    await fence_case(dut, [pack_phys(1, 2, 3, 77, 5)])


# ============================================================================
# Row order
# ============================================================================
@cocotb.test()
async def test_row_order(dut):
    """Mixed elements whose steps share rows, so same-row steps must not overlap."""
    rng = random.Random(303)
    await start(dut, rng, dut._log)
    addresses = row_walk(range(3), range(16), bank_groups=2)
    program = Program()
    program.add_pass(addresses, op_list("w0"), BG_ROWSTR)
    program.add_pass(addresses, op_list("r0 w1 r1"), BG_ROWSTR)
    shuffled = list(addresses)
    rng.shuffle(shuffled)
    program.add_pass(shuffled, op_list("r1 w0 w1 r1"), BG_ROWSTR)
    program.add_pass(addresses[::-1], op_list("r1 r1 w0"), BG_ROWSTR)
    env = make_env(dut, program, rng)
    env.reorder = True
    env.ar_rate = 0.8
    env.aw_rate = 0.8
    env.read_latency = (5, 50)
    env.write_latency = (3, 30)
    assert await env.run(40000), "did not finish"
    dut._log.info("%d steps done in %d cycles", len(program.steps), env.cycle)
    finish(env)


# ============================================================================
# ID and context exhaustion
# ============================================================================
@cocotb.test()
async def test_ids_exhausted(dut):
    """Slow responses, so every read ID, every write ID and every context runs out."""
    rng = random.Random(808)
    await start(dut, rng, dut._log)
    addresses = [pack_phys(0, 0, 0, row, col) for col in range(2) for row in range(256)]
    program = Program()
    program.add_pass(addresses, op_list("w0"), BG_COLSTR)
    program.add_pass(addresses, op_list("r0"), BG_COLSTR)
    program.add_pass(addresses, op_list("r0 w1"), BG_COLSTR)
    env = make_env(dut, program, rng)
    env.reorder = True
    env.read_latency = (250, 400)
    env.write_latency = (150, 300)
    full = []

    async def watch_contexts():
        busy = dut.u_issue.u_ctx.busy
        while True:
            await FallingEdge(dut.clk)
            if busy.value.is_resolvable and int(busy.value) == (1 << 64) - 1:
                full.append(env.cycle)

    watcher = cocotb.start_soon(watch_contexts())
    assert await env.run(40000), "did not finish"
    watcher.cancel()
    dut._log.info("most in flight: %d reads, %d writes, all contexts busy in %d cycles",
                  env.most_reads, env.most_writes, len(full))
    finish(env)
    assert full, "contexts never ran out"
    assert env.most_reads == 128, "read IDs never ran out"
    assert env.most_writes == 64, "write IDs never ran out"


# ============================================================================
# Abort
# ============================================================================
@cocotb.test()
async def test_abort_w_owed(dut):
    """Halt mid-element while WREADY is low and W beats are owed."""
    rng = random.Random(404)
    await start(dut, rng, dut._log)
    addresses = row_walk(range(8), range(32))
    program = Program()
    program.add_pass(addresses, op_list("w1"), BG_KEYED, fence=False)
    env = make_env(dut, program, rng)
    env.reorder = True
    env.read_latency = (10, 60)
    env.write_latency = (5, 40)

    for _ in range(150):
        await env.run_cycle()
    env.w_block_until = env.cycle + 300
    for _ in range(40):
        await env.run_cycle()
    owed = len(env.aw_times) - env.w_count
    dut._log.info("halt with %d W beats owed, %d AW sent", owed, len(env.aw_times))
    assert owed > 0, "no W beat owed at the halt"
    dut.halt.value = 1
    env.halted = True

    # Steps already on their way are taken and dropped, then the source stops
    for _ in range(10):
        await env.run_cycle()
    env.stop_steps = True
    assert await env.run(5000), "did not drain after the halt"
    dut._log.info("drained at cycle %d, %d requests accepted after the halt",
                  env.cycle, env.late_issue)
    env.final_checks(every_op=False)
    for step in program.steps:
        for op in step.ops:
            if op.issued and not op.responded:
                env.error(f"issued op of step {step.number} never completed")
            if op.issued and not op.write and not op.returned:
                env.error(f"issued read of step {step.number} never returned")
    if env.next_step >= len(program.steps):
        env.error("the whole element ran, so the halt dropped nothing")
    assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"


# ============================================================================
# Reset
# ============================================================================
@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Soft reset under traffic, then a new element from the first cycle after it."""
    rng = random.Random(707)
    await start(dut, rng, dut._log)
    space = row_walk(range(4), range(16), bank_groups=2)
    before = Program()
    before.add_pass(space, op_list("w0"), BG_KEYED)
    before.add_pass(space, op_list("r0 r0"), BG_KEYED)
    env = make_env(dut, before, rng)
    env.reorder = True
    env.aw_rate = 0.7
    env.read_latency = (10, 60)
    env.write_latency = (5, 40)
    for _ in range(260):
        await env.run_cycle()
    assert env.reads_out or env.writes_out, "nothing in flight at the reset"
    dut._log.info("reset with %d reads and %d writes in flight", len(env.reads_out),
                  len(env.writes_out))

    # Responses owed to the old run are dropped outside the unit
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.idle_inputs()
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("ar_valid", "aw_valid", "w_valid", "ret_valid", "werr_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    after = Program()
    after.add_pass(space, op_list("w1"), BG_CHECKER)
    after.add_pass(space, op_list("r1 w0 r0"), BG_CHECKER)
    env = make_env(dut, after, rng)
    env.reorder = True
    env.read_latency = (10, 60)
    env.write_latency = (5, 40)
    env.plan()
    env.apply()
    await env.run_cycle()
    assert env.next_step == 1, "step not taken in the first cycle after reset"
    assert await env.run(30000), "did not finish after the reset"
    finish(env)


# ============================================================================
# Streaming
# ============================================================================
async def stream_case(dut, ops, label, write_latency):
    rng = random.Random(505)
    await start(dut, rng, dut._log)
    addresses = row_walk(range(4), range(128), bank_groups=4)
    program = Program()
    program.add_pass(addresses, op_list(ops), BG_SOLID, fence=False)
    env = make_env(dut, program, rng)
    env.read_latency = (80, 80)
    env.write_latency = write_latency
    sent = []
    env.on_step_sent = lambda step: sent.append(env.cycle)
    assert await env.run(20000), "did not finish"
    times = env.ar_times if ops == "r0" else env.aw_times
    measured = rate(times)
    dut._log.info("%s stream: %d bursts, %.3f accepted a cycle (target %.2f), first "
                  "request %d cycles after the first step", label, len(times), measured,
                  STREAM_TARGET, times[0] - sent[0])
    finish(env)
    assert measured >= STREAM_TARGET, f"{label} rate {measured:.3f} below {STREAM_TARGET}"


@cocotb.test()
async def test_read_stream(dut):
    """Sequential read element, every AR accepted, R after 80 cycles."""
    await stream_case(dut, "r0", "read", (40, 40))


@cocotb.test()
async def test_write_stream(dut):
    """Sequential write element, AW and W always ready, B within 40 cycles."""
    await stream_case(dut, "w0", "write", (1, 40))


@cocotb.test()
async def test_mixed_stream(dut):
    """Read-then-write element, row fastest, R after 80 cycles and B within 40."""
    rng = random.Random(606)
    await start(dut, rng, dut._log)
    addresses = [pack_phys(0, 0, 0, row, col) for col in range(8) for row in range(128)]
    program = Program()
    program.add_pass(addresses, op_list("r0 w1"), BG_SOLID, fence=False)
    env = make_env(dut, program, rng)
    env.read_latency = (80, 80)
    env.write_latency = (1, 40)
    assert await env.run(60000), "did not finish"
    times = sorted(env.ar_times + env.aw_times)
    measured = rate(times)
    dut._log.info("mixed stream: %d bursts, %.3f accepted a cycle (target %.2f)",
                  len(times), measured, STREAM_TARGET)
    finish(env)
    assert measured >= STREAM_TARGET, f"mixed rate {measured:.3f} below {STREAM_TARGET}"


@cocotb.test()
async def test_mixed_column_stream(dut):
    """Read-then-write element, column fastest, R after 80 cycles and B within 40."""
    rng = random.Random(909)
    await start(dut, rng, dut._log)
    program = Program()
    program.add_pass(row_walk(range(2), range(64)), op_list("r0 w1"), BG_SOLID, fence=False)
    env = make_env(dut, program, rng)
    env.read_latency = (80, 80)
    env.write_latency = (1, 40)
    assert await env.run(60000), "did not finish"
    times = sorted(env.ar_times + env.aw_times)
    measured = rate(times)
    dut._log.info("mixed column stream: %d bursts, %.3f accepted a cycle (target %.2f)",
                  len(times), measured, STREAM_TARGET)
    finish(env)
    assert measured >= STREAM_TARGET, f"mixed rate {measured:.3f} below {STREAM_TARGET}"
