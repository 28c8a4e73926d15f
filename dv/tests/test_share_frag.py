# =============================================================================
# test_share_frag.py : ow_share mission burst fragment tests
# =============================================================================

import random

import cocotb

from test_share import (DECERR, EXOKAY, FIXED, INCR, MODE_OFFLINE, MODE_ONLINE, OKAY, SLVERR,
                        SRC_CPU, SRC_TM, WRAP, Env, fragments)

PAGE = 4096
BEAT_SIZE = 6


def burst_request(env, rng, beats, burst=INCR, size=None, lock=0, ident=None, unaligned=True):
    """One mission burst inside its own 4 KB page."""
    largest = BEAT_SIZE
    while (beats << largest) > PAGE:
        largest -= 1
    size = rng.randint(0, largest) if size is None else size
    span = beats << size
    if burst == WRAP:
        offset = rng.randrange(0, PAGE // span) * span + (rng.randrange(0, beats) << size)
    elif unaligned:
        offset = rng.randrange(0, PAGE - span + 1)
    else:
        offset = rng.randrange(0, (PAGE - span) // (1 << size) + 1) << size
    return {
        "id": rng.randrange(16) if ident is None else ident,
        "addr": env.unique_address() | offset, "len": beats - 1, "size": size,
        "burst": burst, "lock": lock, "cache": rng.randrange(16), "prot": rng.randrange(8),
        "qos": rng.randrange(16),
    }


def quiet(env):
    for master in env.masters:
        master.read_rate = 0.0
        master.write_rate = 0.0
    env.bist.rate = 0.0


def scripted_done(env):
    return all(not m.read_script and not m.write_script for m in env.masters)


async def run_scripts(env, limit):
    for _ in range(limit):
        await env.step()
        if scripted_done(env):
            return
    env.fail("scripted bursts were not all taken by the ports")


def mission_fragments(env):
    return env.ctrl.accepted_by_source[SRC_TM] + env.ctrl.accepted_by_source[SRC_CPU]


@cocotb.test()
async def fragment_lengths(dut):
    """INCR bursts of 1 to 256 beats at any size and start, FIXED, WRAP and locked."""
    env = Env(dut, seed=21)
    quiet(env)
    await env.start(weights=(2, 2))
    rng = random.Random(2101)
    env.ctrl.ready_rate = {"ar": 0.9, "aw": 0.9, "w": 0.95}
    env.ctrl.response_rate = 1.0
    env.ctrl.latency = (4, 30)
    tm, cpu = env.masters
    for master in env.masters:
        master.ready_rate = 0.95
    expected = 0

    # Every length up to 72 beats, both ends of the 8-bit len, and a spread
    lengths = list(range(1, 73)) + list(range(125, 133)) + list(range(249, 257))
    lengths += rng.sample(range(73, 249), 16)
    for beats in lengths:
        reader, writer = (tm, cpu) if beats % 2 else (cpu, tm)
        reader.read_script.append(burst_request(env, rng, beats))
        writer.write_script.append(burst_request(env, rng, beats))
    for beats in (8, 16):
        for burst in (FIXED, WRAP):
            for master in env.masters:
                master.read_script.append(burst_request(env, rng, beats, burst=burst))
                master.write_script.append(burst_request(env, rng, beats, burst=burst))
    for beats in (5, 8, 17, 64, 256):
        for master in env.masters:
            master.read_script.append(burst_request(env, rng, beats, lock=1))
            master.write_script.append(burst_request(env, rng, beats, lock=1))
    for master in env.masters:
        rng.shuffle(master.read_script)
        rng.shuffle(master.write_script)
        expected += sum(len(fragments(r)) for r in master.read_script + master.write_script)
    await run_scripts(env, 60000)
    await env.drain(limit=60000)
    seen = mission_fragments(env)
    dut._log.info("fragment_lengths: %d mission fragments at the controller, %d expected",
                  seen, expected)
    if seen != expected:
        env.fail(f"{seen} mission fragments at the controller, expected {expected}")
    for master in env.masters:
        if master.results["slverr"] or master.results["mixed"]:
            env.fail(f"{master.prefix} results {master.results}")
    env.finish("fragment_lengths")


@cocotb.test()
async def worst_write_response(dut):
    """Controller responses differ per fragment, one B per burst with the worst."""
    env = Env(dut, seed=22)
    quiet(env)
    await env.start(weights=(3, 2))
    rng = random.Random(2202)
    env.ctrl.resp_choices = [OKAY, OKAY, OKAY, OKAY, EXOKAY, EXOKAY, SLVERR, DECERR]
    for master in env.masters:
        for _ in range(120):
            beats = rng.choice([1, 3, 4, 5, 8, 9, 16, 31, 64])
            master.write_script.append(burst_request(env, rng, beats, ident=rng.randrange(4)))
            master.read_script.append(burst_request(env, rng, beats, ident=rng.randrange(4)))
    await run_scripts(env, 30000)
    await env.drain(limit=30000)
    folded = 0
    for master in env.masters:
        for request, states in master.bursts_done:
            if "beat_forwarded" in request or len(request["fragments"]) < 2:
                continue
            codes = [env.resp[piece["addr"]] for piece in request["fragments"]]
            if max(codes[:-1]) > codes[-1]:
                folded += 1
    dut._log.info("worst_write_response: %d writes whose worst response was on an earlier "
                  "fragment", folded)
    if folded < 20:
        env.fail(f"only {folded} writes with the worst response before the last fragment")
    env.finish("worst_write_response")


@cocotb.test()
async def refusal_mid_burst(dut):
    """Mode toggled under long bursts of one ID, later fragments refused."""
    env = Env(dut, seed=23)
    quiet(env)
    await env.start(weights=(2, 2))
    rng = random.Random(2303)
    env.ctrl.ready_rate = {"ar": 0.3, "aw": 0.3, "w": 0.8}
    env.ctrl.latency = (10, 60)
    for master in env.masters:
        for _ in range(80):
            beats = rng.choice([16, 24, 32, 7, 2])
            master.read_script.append(burst_request(env, rng, beats, size=BEAT_SIZE, ident=5))
            master.write_script.append(burst_request(env, rng, beats, size=BEAT_SIZE, ident=5))
    while not scripted_done(env) and env.cycle < 40000:
        env.mode = MODE_OFFLINE if env.mode != MODE_OFFLINE else MODE_ONLINE
        await env.run(rng.randint(15, 70))
    env.mode = MODE_ONLINE
    await env.drain(limit=30000)
    cut_reads = cut_writes = 0
    for master in env.masters:
        for request, states in master.bursts_done:
            if not (any(states) and not all(states)):
                continue
            if "beat_forwarded" in request:
                first_refused = states.index(False)
                if all(states[:first_refused]) and not any(states[first_refused:]):
                    cut_reads += 1
            elif states[0] and not states[-1]:
                cut_writes += 1
    dut._log.info("refusal_mid_burst: reads with controller data then SLVERR beats: %d, "
                  "writes cut by the switch: %d", cut_reads, cut_writes)
    for master in env.masters:
        dut._log.info("refusal_mid_burst: %s results %s", master.prefix, master.results)
    if cut_reads < 3 or cut_writes < 3:
        env.fail(f"too few bursts cut by offline mode: {cut_reads} reads, {cut_writes} writes")
    env.finish("refusal_mid_burst")


@cocotb.test()
async def write_data_first(dut):
    """Long writes with W ahead of AW on one port and W behind AW on the other."""
    env = Env(dut, seed=24)
    quiet(env)
    await env.start(weights=(4, 4))
    rng = random.Random(2404)
    tm, cpu = env.masters
    tm.aw_lag = 25
    cpu.w_delay = 30
    for master in env.masters:
        for _ in range(60):
            beats = rng.choice([5, 8, 16, 33, 64])
            burst = rng.choice([INCR, INCR, INCR, FIXED, WRAP])
            if burst != INCR:
                beats = rng.choice([8, 16])
            master.write_script.append(burst_request(env, rng, beats, burst=burst))
        master.read_rate = 0.1
    await run_scripts(env, 30000)
    await env.drain(limit=30000)
    for master in env.masters:
        if master.results["okay"] < 60:
            env.fail(f"{master.prefix} results {master.results}")
    env.finish("write_data_first")


@cocotb.test()
async def fragment_rate(dut):
    """One fragment a cycle from a port, alone and with both ports saturating."""
    env = Env(dut, seed=25)
    quiet(env)
    await env.start(weights=(1, 1))
    rng = random.Random(2505)
    env.ctrl.ready_rate = {"ar": 1.0, "aw": 1.0, "w": 1.0}
    env.ctrl.response_rate = 1.0
    env.ctrl.latency = (20, 20)
    tm, cpu = env.masters
    for master in env.masters:
        master.ready_rate = 1.0
        master.w_rate = 1.0
    window = 200

    async def measure(label, readers, writers):
        for master in readers:
            master.read_script = [burst_request(env, rng, 16, size=BEAT_SIZE, ident=n % 16,
                                                unaligned=False) for n in range(120)]
        for master in writers:
            master.write_script = [burst_request(env, rng, 16, size=BEAT_SIZE, ident=n % 16,
                                                 unaligned=False) for n in range(60)]
        await env.run(30)
        before = list(env.ctrl.accepted_by_source)
        beats_before = env.ctrl.w_beat_count
        await env.run(window)
        taken = [now - then for now, then in zip(env.ctrl.accepted_by_source, before)]
        w_rate = (env.ctrl.w_beat_count - beats_before) / window
        for master in env.masters:
            master.read_script = []
            master.write_script = []
        await env.drain(limit=20000)
        dut._log.info("fragment_rate: %s: fragments a cycle TM %.3f, CPU %.3f, W beats a "
                      "cycle %.3f", label, taken[SRC_TM] / window, taken[SRC_CPU] / window,
                      w_rate)
        return taken, w_rate

    taken, _ = await measure("TM reads alone", [tm], [])
    if taken[SRC_TM] < 0.95 * window:
        env.fail(f"TM alone gave {taken[SRC_TM]} read fragments in {window} cycles")
    taken, _ = await measure("CPU reads alone", [cpu], [])
    if taken[SRC_CPU] < 0.95 * window:
        env.fail(f"CPU alone gave {taken[SRC_CPU]} read fragments in {window} cycles")
    taken, _ = await measure("both ports reading", [tm, cpu], [])
    if taken[SRC_TM] + taken[SRC_CPU] < 0.95 * window or min(taken[SRC_TM], taken[SRC_CPU]) \
            < 0.45 * window:
        env.fail(f"both ports gave {taken[SRC_TM]} and {taken[SRC_CPU]} read fragments")
    _, w_rate = await measure("TM writes alone", [], [tm])
    if w_rate < 0.95:
        env.fail(f"TM alone wrote {w_rate:.3f} W beats a cycle")
    _, w_rate = await measure("both ports writing", [], [tm, cpu])
    if w_rate < 0.95:
        env.fail(f"both ports wrote {w_rate:.3f} W beats a cycle")
    env.finish("fragment_rate")
