# ============================================================================
# issue_env.py : controller model and scoreboard for the issue unit
# ============================================================================

import random

from cocotb.triggers import FallingEdge, RisingEdge

# ============================================================================
# Data generator, from the interface specification section 8.1
# ============================================================================
MASK64 = (1 << 64) - 1
GOLDEN = 0x9E3779B97F4A7C15
ROTATIONS = (13, 29, 41, 7)
LANES = 72
BEATS = 8
BG_SOLID, BG_CHECKER, BG_ROWSTR, BG_COLSTR, BG_KEYED = 0, 1, 2, 3, 4
RESP_OKAY, RESP_SLVERR = 0, 2


def rotl64(value, amount):
    return ((value << amount) | (value >> (64 - amount))) & MASK64


def burst(seed, bg_word, phys, background, invert):
    """Burst word as (wdata, wuser) for one write or expected read."""
    if background == BG_KEYED:
        key = 0
        for lane in range(9):
            x = seed ^ phys
            y = (((seed & 0xFFFFFFFF) << 32) | (seed >> 32)) ^ GOLDEN
            y ^= int.from_bytes(bytes([lane]) * 8, "little")
            for amount in ROTATIONS:
                x = (x + y) & MASK64
                y = rotl64(y, amount) ^ x
            key |= (x ^ y) << (64 * lane)
        beats = [(key >> (LANES * b)) & ((1 << LANES) - 1) for b in range(BEATS)]
    else:
        row0 = (phys >> 7) & 1
        beats = []
        for b in range(BEATS):
            flip = 0
            if background in (BG_CHECKER, BG_ROWSTR):
                flip ^= row0
            if background in (BG_CHECKER, BG_COLSTR):
                flip ^= b & 1
            beats.append(bg_word ^ (((1 << LANES) - 1) if flip else 0))
    data = 0
    check = 0
    for b, bits in enumerate(beats):
        if invert:
            bits ^= (1 << LANES) - 1
        data |= (bits & MASK64) << (64 * b)
        check |= (bits >> 64) << (8 * b)
    return data, check


# ============================================================================
# Addresses
# ============================================================================
def pack_phys(rank, bank_group, bank, row, col):
    return col | (row << 7) | (bank << 24) | (bank_group << 26) | (rank << 28)


def encode(phys):
    """AXI address under the reset map of the interface specification."""
    col = phys & 0x7F
    row = (phys >> 7) & 0x1FFFF
    bank = (phys >> 24) & 3
    bank_group = (phys >> 26) & 3
    rank = (phys >> 28) & 3
    return (col << 6) | (bank_group << 13) | (bank << 15) | (row << 17) | (rank << 34)


def row_key(phys):
    return phys >> 7


# ============================================================================
# Program
# ============================================================================
class Op:
    def __init__(self, step, index, write, invert):
        self.step = step
        self.index = index
        self.write = write
        self.invert = invert
        self.issued = False
        self.responded = False
        self.returned = False
        self.writer = None      # for a read: the write it must see


class Step:
    def __init__(self, number, pass_index, phys, ops, background, fence, row_order):
        self.number = number
        self.pass_index = pass_index
        self.phys = phys
        self.addr = encode(phys)
        self.ops = [Op(self, k, w, v) for k, (w, v) in enumerate(ops)]
        self.background = background
        self.element = pass_index % 64
        self.iteration = pass_index // 64
        self.fence = fence
        self.row_order = row_order
        self.responses = 0

    def complete(self):
        return self.responses == len(self.ops)


class Program:
    """Passes of steps in program order, with the ordering each op needs."""

    def __init__(self):
        self.passes = []
        self.steps = []

    def add_pass(self, addresses, ops, background, fence=None):
        index = len(self.passes)
        has_write = any(w for w, _ in ops)
        mixed = has_write and any(not w for w, _ in ops)
        if fence is None:
            previous_write = index > 0 and self.passes[-1]["write"]
            fence = index > 0 and (has_write or previous_write)
        steps = []
        for position, phys in enumerate(addresses):
            step = Step(len(self.steps), index, phys, ops, background,
                        fence and position == 0, mixed)
            steps.append(step)
            self.steps.append(step)
        self.passes.append({"steps": steps, "write": has_write, "fence": fence})
        return steps

    def finish(self):
        """Work out the write each read must see, and the per-address op lists."""
        last_write = {}
        self.by_address = {}
        self.reads = {}
        for step in self.steps:
            for op in step.ops:
                self.by_address.setdefault(step.addr, []).append(op)
                if op.write:
                    last_write[step.addr] = op
                else:
                    op.writer = last_write.get(step.addr)
                    key = (step.addr, step.element, step.iteration, op.index)
                    assert key not in self.reads, "test program reads one key twice"
                    self.reads[key] = op
        self.next_issue = {addr: 0 for addr in self.by_address}
        self.row_steps = {}
        for step in self.steps:
            self.row_steps.setdefault((step.pass_index, row_key(step.phys)), []).append(step)


# ============================================================================
# Controller model and scoreboard
# ============================================================================
class IssueEnv:
    """Drives steps, plays the controller and checks every ordering rule."""

    def __init__(self, dut, program, seed, bg_word, rng, log):
        self.dut = dut
        self.program = program
        self.seed = seed
        self.bg_word = bg_word
        self.rng = rng
        self.log = log
        self.errors = []
        self.cycle = 0

        # Channel settings, changed by the tests
        self.step_rate = 1.0
        self.ar_rate = 1.0
        self.aw_rate = 1.0
        self.w_rate = 1.0
        self.r_rate = 1.0
        self.b_rate = 1.0
        self.read_latency = (80, 80)
        self.write_latency = (40, 40)
        self.error_rate = 0.0
        self.reorder = False
        self.aw_block_until = 0
        self.w_block_until = 0
        self.on_step_sent = None
        self.stop_steps = False

        # Controller state
        self.memory = {}
        self.reads_out = {}
        self.writes_out = {}
        self.aw_queue = []
        self.w_queue = []
        self.pending_reads = []
        self.pending_writes = []
        self.expected_returns = []
        self.expected_werr = []
        self.next_step = 0

        # Counters
        self.ar_times = []
        self.aw_times = []
        self.w_count = 0
        self.returns = 0
        self.halted = False
        self.late_issue = 0
        self.most_reads = 0
        self.most_writes = 0

        # Values driven for the current cycle
        self.drive = {}

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # ------------------------------------------------------------------
    # Ordering checks at AR and AW
    # ------------------------------------------------------------------
    def step_may_issue(self, step):
        if step.row_order:
            for other in self.program.row_steps[(step.pass_index, row_key(step.phys))]:
                if other.number >= step.number:
                    break
                if not other.complete():
                    self.error(f"row order: step {step.number} issued before step "
                               f"{other.number} of row {row_key(step.phys):#x} completed")
                    break
        first = self.program.passes[step.pass_index]["steps"][0]
        if self.program.passes[step.pass_index]["fence"] and first.fence:
            for earlier in self.program.passes[:step.pass_index]:
                if not all(s.complete() for s in earlier["steps"]):
                    self.error(f"fence: step {step.number} of pass {step.pass_index} "
                               f"issued before pass {self.program.passes.index(earlier)} drained")
                    break

    def take_op(self, addr, write):
        ops = self.program.by_address.get(addr)
        if ops is None:
            self.error(f"request to address {addr:#x} outside the program")
            return None
        position = self.program.next_issue[addr]
        if position >= len(ops):
            self.error(f"extra request to address {addr:#x}")
            return None
        op = ops[position]
        if op.write != write:
            kind = "write" if write else "read"
            self.error(f"{kind} to {addr:#x} out of program order (step {op.step.number}, "
                       f"op {op.index} is next)")
            return None
        for earlier in ops[:position]:
            if write and not earlier.responded:
                self.error(f"write to {addr:#x} issued before an earlier op's response")
                break
            if not write and earlier.write and not earlier.responded:
                self.error(f"read to {addr:#x} issued before an earlier write's B")
                break
        self.step_may_issue(op.step)
        self.program.next_issue[addr] = position + 1
        op.issued = True
        if self.halted:
            self.late_issue += 1
        return op

    def respond(self, op):
        op.responded = True
        op.step.responses += 1

    # ------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------
    def sample(self):
        """Handshakes of this cycle, read just before the rising edge."""
        dut = self.dut
        d = self.drive

        # Step channel
        if d.get("step_valid") and int(dut.step_ready.value):
            step = self.program.steps[self.next_step]
            self.next_step += 1
            if self.on_step_sent:
                self.on_step_sent(step)

        # AR
        if int(dut.ar_valid.value) and d.get("ar_ready"):
            rid = int(dut.ar_id.value)
            addr = int(dut.ar_addr.value)
            if rid in self.reads_out:
                self.error(f"AR reuses outstanding read ID {rid}")
            op = self.take_op(addr, False)
            low, high = self.read_latency
            due = self.cycle + self.rng.randint(low, high)
            self.reads_out[rid] = op
            self.most_reads = max(self.most_reads, len(self.reads_out))
            self.pending_reads.append((due, rid, addr))
            self.ar_times.append(self.cycle)

        # AW and W
        if int(dut.aw_valid.value) and d.get("aw_ready"):
            wid = int(dut.aw_id.value)
            addr = int(dut.aw_addr.value)
            if wid in self.writes_out:
                self.error(f"AW reuses outstanding write ID {wid}")
            op = self.take_op(addr, True)
            self.writes_out[wid] = (op, addr)
            self.most_writes = max(self.most_writes, len(self.writes_out))
            self.aw_queue.append((wid, addr, op))
            self.aw_times.append(self.cycle)
        if int(dut.w_valid.value) and d.get("w_ready"):
            self.w_queue.append((int(dut.w_data.value), int(dut.w_check.value)))
            self.w_count += 1
        while self.aw_queue and self.w_queue:
            wid, addr, op = self.aw_queue.pop(0)
            data, check = self.w_queue.pop(0)
            if op is not None:
                want = burst(self.seed, self.bg_word, op.step.phys, op.step.background,
                             op.invert)
                if (data, check) != want:
                    self.error(f"W data of write ID {wid} to {addr:#x} wrong")
            low, high = self.write_latency
            due = self.cycle + self.rng.randint(low, high)
            self.pending_writes.append((due, wid, addr, data, check))

        # Responses delivered this cycle (ready is checked by the bound checker)
        if d.get("r_valid"):
            if not int(dut.r_ready.value):
                self.error("r_ready low")
            rid = d["r_id"]
            op = self.reads_out.pop(rid)
            if op is not None:
                self.respond(op)
            self.expected_returns.append((op, d["r_addr"], d["r_resp"], d["r_data"],
                                          d["r_check"]))
        if d.get("b_valid"):
            if not int(dut.b_ready.value):
                self.error("b_ready low")
            wid = d["b_id"]
            op, addr = self.writes_out.pop(wid)
            if op is not None:
                self.respond(op)
            if d["b_resp"] != RESP_OKAY:
                self.expected_werr.append((wid, d["b_resp"], addr))

        # Read return, one cycle after R
        if int(dut.ret_valid.value):
            self.check_return()

        # Write error
        if int(dut.werr_valid.value):
            got = (int(dut.werr_id.value), int(dut.werr_resp.value), int(dut.werr_addr.value))
            if not self.expected_werr:
                self.error(f"unexpected write error {got}")
            elif self.expected_werr.pop(0) != got:
                self.error(f"write error {got} does not match")

    def check_return(self):
        dut = self.dut
        if not self.expected_returns:
            self.error("read return with no R")
            return
        op, addr, resp, data, check = self.expected_returns.pop(0)
        self.returns += 1
        got_addr = int(dut.ret_addr.value)
        if got_addr != addr:
            self.error(f"return address {got_addr:#x}, R was for {addr:#x}")
        if int(dut.ret_resp.value) != resp:
            self.error("return resp differs from RRESP")
        if op is None:
            return
        step = op.step
        fields = (int(dut.ret_element.value), int(dut.ret_op.value),
                  int(dut.ret_iteration.value), int(dut.ret_background.value),
                  int(dut.ret_invert.value))
        want = (step.element, op.index, step.iteration, step.background, int(op.invert))
        if fields != want:
            self.error(f"return tag {fields}, expected {want}")
        if op.returned:
            self.error(f"read of step {step.number} op {op.index} returned twice")
        op.returned = True
        got = (int(dut.ret_data.value), int(dut.ret_check.value))
        if got != (data, check):
            self.error("return data differs from RDATA")
        if op.writer is None:
            expect = (0, 0)
        else:
            writer = op.writer
            expect = burst(self.seed, self.bg_word, writer.step.phys, writer.step.background,
                           writer.invert)
        if resp == RESP_OKAY and got != expect:
            self.error(f"read of step {step.number} op {op.index} at {addr:#x} did not see "
                       f"the last write in program order")

    def plan(self):
        """Values to drive in the next cycle."""
        rng = self.rng
        d = {}
        now = self.cycle + 1

        # Step, held until taken
        previous = self.drive
        pending = (self.program.steps[self.next_step]
                   if self.next_step < len(self.program.steps) else None)
        if previous.get("step_valid") and previous["step"] is pending:
            d["step_valid"] = 1
            d["step"] = pending
        elif pending is not None and not self.stop_steps and rng.random() < self.step_rate:
            d["step_valid"] = 1
            d["step"] = pending
        else:
            d["step_valid"] = 0

        d["ar_ready"] = int(rng.random() < self.ar_rate)
        d["aw_ready"] = int(now >= self.aw_block_until and rng.random() < self.aw_rate)
        d["w_ready"] = int(now >= self.w_block_until and rng.random() < self.w_rate)

        # R: a random read that is due, so reads pass each other across IDs
        d["r_valid"] = 0
        due = [entry for entry in self.pending_reads if entry[0] <= now]
        if due and rng.random() < self.r_rate:
            entry = rng.choice(due) if self.reorder else min(due)
            self.pending_reads.remove(entry)
            _, rid, addr = entry
            data, check = self.memory.get(addr, (0, 0))
            resp = RESP_SLVERR if rng.random() < self.error_rate else RESP_OKAY
            d.update(r_valid=1, r_id=rid, r_addr=addr, r_data=data, r_check=check, r_resp=resp)

        # B: a random write that is due, applied to memory now
        d["b_valid"] = 0
        due = [entry for entry in self.pending_writes if entry[0] <= now]
        if due and rng.random() < self.b_rate:
            entry = rng.choice(due) if self.reorder else min(due)
            self.pending_writes.remove(entry)
            _, wid, addr, data, check = entry
            self.memory[addr] = (data, check)
            resp = RESP_SLVERR if rng.random() < self.error_rate else RESP_OKAY
            d.update(b_valid=1, b_id=wid, b_resp=resp)
        self.drive = d

    def apply(self):
        dut = self.dut
        d = self.drive
        dut.step_valid.value = d["step_valid"]
        if d["step_valid"]:
            step = d["step"]
            ops = 0
            for op in step.ops:
                ops |= (int(op.write) | (int(op.invert) << 1)) << (2 * op.index)
            dut.step_phys.value = step.phys
            dut.step_addr.value = step.addr
            dut.step_ops.value = ops
            dut.step_op_count.value = len(step.ops)
            dut.step_background.value = step.background
            dut.step_element.value = step.element
            dut.step_iteration.value = step.iteration
            dut.step_fence.value = int(step.fence)
            dut.step_row_order.value = int(step.row_order)
        dut.ar_ready.value = d["ar_ready"]
        dut.aw_ready.value = d["aw_ready"]
        dut.w_ready.value = d["w_ready"]
        dut.r_valid.value = d["r_valid"]
        if d["r_valid"]:
            dut.r_id.value = d["r_id"]
            dut.r_data.value = d["r_data"]
            dut.r_check.value = d["r_check"]
            dut.r_resp.value = d["r_resp"]
            dut.r_last.value = 1
        dut.b_valid.value = d["b_valid"]
        if d["b_valid"]:
            dut.b_id.value = d["b_id"]
            dut.b_resp.value = d["b_resp"]

    def idle_inputs(self):
        self.drive = {"step_valid": 0, "ar_ready": 0, "aw_ready": 0, "w_ready": 0,
                      "r_valid": 0, "b_valid": 0}
        self.apply()

    async def run_cycle(self):
        await FallingEdge(self.dut.clk)
        self.sample()
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.plan()
        self.apply()

    def outstanding(self):
        return (self.reads_out or self.writes_out or self.pending_reads
                or self.pending_writes or self.aw_queue or self.expected_returns)

    async def run(self, limit, stop_when_idle=True):
        """Run until every step is sent and the unit is idle with nothing owed."""
        idle_cycles = 0
        for _ in range(limit):
            await self.run_cycle()
            done = ((self.next_step >= len(self.program.steps) or self.stop_steps)
                    and not self.outstanding() and int(self.dut.issue_idle.value))
            idle_cycles = idle_cycles + 1 if done else 0
            if stop_when_idle and idle_cycles >= 4:
                return True
        return False

    def final_checks(self, every_op=True):
        if every_op:
            for step in self.program.steps:
                for op in step.ops:
                    if not op.responded:
                        self.error(f"step {step.number} op {op.index} never completed")
                        return
                    if not op.write and not op.returned:
                        self.error(f"read of step {step.number} op {op.index} never returned")
                        return
        if self.w_count != len(self.aw_times):
            self.error(f"{len(self.aw_times)} AW but {self.w_count} W")
        if self.expected_werr:
            self.error(f"{len(self.expected_werr)} write errors not reported")
