# ============================================================================
# top_env.py : ow_top testbench environment and run helpers
# ============================================================================

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from ddr_ctrl import BurstMemory, DdrController
from dram_faults import DramFaults
from ow_ref import (REG, BITMAP_REGS, CLASS_NAMES, CTRL_ABORT, CTRL_CLASSIFY,
                    CTRL_SOFT_RESET, CTRL_START, IRQ_BITMAP_OVF, STATE_ABORTED, STATE_DONE,
                    STATE_FATAL, STATE_PROG_ERROR, LogRecord, ReferenceModel, end)
from scoreboards import IdScoreboard, OrderScoreboard, RequestScoreboard, source_of

CLOCK_PS     = 3200
FINAL_STATES = (STATE_DONE, STATE_ABORTED, STATE_PROG_ERROR, STATE_FATAL)
IRQ_FINAL    = 0x7
APB_WAIT_LIMIT = 16

MISSION_INPUTS = ("awvalid", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock",
                  "awcache", "awprot", "awqos", "wvalid", "wdata", "wstrb", "wlast",
                  "arvalid", "arid", "araddr", "arlen", "arsize", "arburst", "arlock",
                  "arcache", "arprot", "arqos")


class Status:
    __slots__ = ("raw", "state", "busy", "srst_busy", "log_full", "bitmap_overflow", "error",
                 "error_index", "classify_busy")

    def __init__(self, raw):
        self.raw = raw
        self.state = raw & 0xF
        self.busy = (raw >> 4) & 1
        self.srst_busy = (raw >> 5) & 1
        self.log_full = (raw >> 6) & 1
        self.bitmap_overflow = (raw >> 7) & 1
        self.error = (raw >> 8) & 0xF
        self.error_index = (raw >> 16) & 0x3F
        self.classify_busy = (raw >> 23) & 1

    def __repr__(self):
        return (f"Status(state={self.state}, busy={self.busy}, srst_busy={self.srst_busy}, "
                f"log_full={self.log_full}, error={self.error}, index={self.error_index})")


class TopEnv:
    """Clock, reset, APB, controller model and BIST run helpers for ow_top.

    env = TopEnv(dut, seed)      clock started, controller model running
    await env.reset()            block and controller reset together
    await env.write(offset, value, error_expected=False), await env.read(offset)
    await env.configure(cfg), await env.load_program(words)
    bench = env.attach(cfg, program, faults=())   reference model and scoreboards
    await env.start(), await env.wait_final(cycles), await env.results()
    await env.abort(), await env.soft_reset(), await env.status()

    start() clears IRQ_STATUS before START, and wait_final() waits for IRQ
    DONE, PROG_ERROR or FATAL, because a STATUS read just after START can
    still show the previous state. An access with an unexpected PSLVERR
    fails the test. The mission ports are left idle (valids low, BREADY and
    RREADY high) unless idle_mission=False, so another environment can drive
    them.
    """

    def __init__(self, dut, seed=1, idle_mission=True):
        self.dut = dut
        self.log = logging.getLogger("cocotb.top_env")
        Clock(dut.clk, CLOCK_PS, unit="ps").start()
        dut.rst_n.value = 0
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.log.setLevel(logging.WARNING)
        self.memory = BurstMemory()
        # the list's seed moves every test's stimulus together
        stimulus_seed = seed * 1_000_003 + int(cocotb.RANDOM_SEED)
        self.ctrl = DdrController(dut, dut.clk, dut.rst_n, seed=stimulus_seed,
                                  memory=self.memory)
        self.ctrl.start()
        if idle_mission:
            self.idle_mission()
        self.bench = None
        self.configured = {}

    def idle_mission(self):
        for port in ("tm_axi", "cpu_axi"):
            for name in MISSION_INPUTS:
                getattr(self.dut, f"{port}_{name}").value = 0
            getattr(self.dut, f"{port}_bready").value = 1
            getattr(self.dut, f"{port}_rready").value = 1

    # ------------------------------------------------------------------------
    # Clock and reset
    # ------------------------------------------------------------------------
    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------
    async def write(self, offset, value, error_expected=False):
        if isinstance(offset, str):
            offset = REG[offset]
        await self.apb.write(offset, value & 0xFFFFFFFF, error_expected=error_expected)

    async def write_response(self, offset, value):
        """One APB write driven on the pins. Returns PSLVERR rather than failing on it."""
        if isinstance(offset, str):
            offset = REG[offset]
        dut = self.dut

        # the APB master releases PSEL on the edge after its last transfer
        await self.apb.wait()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_paddr.value = offset
        dut.apb_pwdata.value = value & 0xFFFFFFFF
        dut.apb_pwrite.value = 1
        dut.apb_pstrb.value = 0xF
        dut.apb_penable.value = 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        for _ in range(APB_WAIT_LIMIT):
            if int(dut.apb_pready.value):
                break
            await FallingEdge(dut.clk)
        else:
            raise TimeoutError(f"APB write to {offset:#x} without PREADY")
        error = int(dut.apb_pslverr.value)
        await RisingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        return error

    async def read(self, offset):
        if isinstance(offset, str):
            offset = REG[offset]
        data = await self.apb.read(offset)
        return int.from_bytes(data, "little") if isinstance(data, bytes) else data

    async def status(self):
        return Status(await self.read("STATUS"))

    async def configure(self, cfg, changed_only=False):
        """Write the configuration, or with changed_only only what differs from the last one."""
        for offset, value in cfg.registers():
            if changed_only and self.configured.get(offset) == value:
                continue
            await self.write(offset, value)
            self.configured[offset] = value

    async def load_program(self, words):
        words = list(words)
        if len(words) < 64:
            words.append(end())
        for index, word in enumerate(words[:64]):
            await self.write(REG["PROG"] + 8 * index, word & 0xFFFFFFFF)
            await self.write(REG["PROG"] + 8 * index + 4, word >> 32)

    # ------------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------------
    def attach(self, cfg, program, faults=()):
        """Fresh memory faults, reference model and scoreboards for one run."""
        self.memory.map = cfg.map
        self.memory.faults = DramFaults(cfg.map, faults) if faults else None
        self.bench = BistBench(cfg, program, self.ctrl)
        return self.bench

    async def start(self, error_expected=False):
        await self.write("IRQ_STATUS", 0xFF)
        await self.write("CTRL", CTRL_START, error_expected=error_expected)

    async def abort(self):
        await self.write("CTRL", CTRL_ABORT)

    async def soft_reset(self):
        await self.write("CTRL", CTRL_SOFT_RESET)

    async def wait_final(self, timeout_cycles, poll=32):
        """Wait for IRQ DONE, PROG_ERROR or FATAL, then return STATUS."""
        waited = 0
        while waited < timeout_cycles:
            if await self.read("IRQ_STATUS") & IRQ_FINAL:
                status = await self.status()
                if status.state in FINAL_STATES and not status.busy:
                    return status
            await ClockCycles(self.dut.clk, poll)
            waited += poll + 3
        raise TimeoutError(f"BIST still running after {timeout_cycles} cycles: "
                           f"{await self.status()}")

    async def classify(self, timeout_cycles=20_000, poll=8):
        """CTRL.CLASSIFY, then wait for STATUS.CLASSIFY_BUSY to clear."""
        await self.write("CTRL", CTRL_CLASSIFY)
        waited = 0
        while waited < timeout_cycles:
            status = await self.status()
            if not status.classify_busy:
                return status
            await ClockCycles(self.dut.clk, poll)
            waited += poll + 3
        raise TimeoutError(f"classifier still busy after {timeout_cycles} cycles: {status}")

    async def read_records(self, count, words=range(8)):
        """Log records 0 to count - 1, only the given 32-bit words read."""
        records = []
        for index in range(count):
            value = 0
            for word in words:
                value |= await self.read(REG["LOG"] + 32 * index + 4 * word) << (32 * word)
            records.append(value)
        return records

    async def read_bitmap(self):
        return [await self.read(REG["BITMAP"] + 4 * j) for j in range(BITMAP_REGS)]

    async def wait_idle_controller(self, timeout_cycles=5000):
        for _ in range(timeout_cycles):
            if self.ctrl.idle():
                return
            await RisingEdge(self.dut.clk)
        raise TimeoutError("controller model still holds transactions")

    async def results(self):
        counters = {}
        for name in ("LOG_COUNT", "LOG_DROPPED", "SUPPRESSED", "READ_ERR_COUNT",
                     "WRITE_ERR_COUNT", "WERR_ADDR_LO", "WERR_ADDR_HI", "WERR_INFO",
                     "STRAY_COUNT", "READ_COUNT", "FAIL_COUNT"):
            counters[name] = await self.read(name)
        counters["DQ_COUNT"] = [await self.read(REG["DQ_COUNT"] + 4 * lane)
                                for lane in range(72)]
        counters["COL_COUNT"] = [await self.read(REG["COL_COUNT"] + 4 * col)
                                 for col in range(128)]
        table = []
        for entry in range(16):
            key = await self.read(REG["ROW_KEY"] + 8 * entry)
            fails = await self.read(REG["ROW_FAILS"] + 8 * entry)
            table.append((key, fails))
        counters["ROW_TABLE"] = table
        records = []
        for index in range(min(counters["LOG_COUNT"] & 0x1FF, 256)):
            value = 0
            for word in range(8):
                value |= await self.read(REG["LOG"] + 32 * index + 4 * word) << (32 * word)
            records.append(value)
        counters["LOG"] = records
        return counters


# ============================================================================
# Reference model and scoreboards on the controller port
# ============================================================================
class BistBench:
    def __init__(self, cfg, program, ctrl):
        self.cfg = cfg
        self.reference = ReferenceModel(cfg, program)
        self.order = OrderScoreboard(self.reference)
        self.ids = IdScoreboard()
        self.requests = RequestScoreboard()
        self.ctrl = ctrl
        self.ar_cycles = []
        self.ar_elements = []
        self.aw_cycles = []
        self.r_cycles = []
        self.enabled = True
        self._hooks = [(ctrl.on_ar, self._on_ar), (ctrl.on_aw, self._on_aw),
                       (ctrl.on_w, self._on_w), (ctrl.on_r, self._on_r),
                       (ctrl.on_b, self._on_b)]
        for observers, hook in self._hooks:
            observers.append(hook)

    def detach(self):
        for observers, hook in self._hooks:
            if hook in observers:
                observers.remove(hook)

    def _on_ar(self, beat):
        self.ids.on_ar(beat)
        self.requests.on_ar(beat)
        if source_of(beat.axi_id) == 0:
            self.ar_cycles.append(beat.cycle)
            read = self.reference.on_ar(beat.axi_id, beat.addr)
            self.ar_elements.append((beat.cycle, read.step.element if read else None))
            self.order.on_ar(beat, read)
            beat.txn.user = read

    def _on_aw(self, beat):
        self.ids.on_aw(beat)
        self.requests.on_aw(beat)
        if source_of(beat.axi_id) == 0:
            self.aw_cycles.append(beat.cycle)
            beat.txn.user = self.reference.on_aw(beat.addr)

    def _on_w(self, beat):
        self.requests.on_w(beat)

    def _on_r(self, beat):
        self.ids.on_r(beat)
        if source_of(beat.axi_id) == 0 and beat.last and not beat.txn.stray:
            self.r_cycles.append(beat.cycle)
            self.reference.on_r(beat.axi_id, beat.data | (beat.user << 512), beat.resp)
            self.order.on_r(beat)

    def _on_b(self, beat):
        self.ids.on_b(beat)
        if source_of(beat.axi_id) == 0 and not beat.txn.stray:
            self.reference.on_b(beat.axi_id, beat.addr, beat.resp)

    def scoreboard_errors(self):
        return (self.order.errors + self.ids.errors + self.requests.errors
                + self.reference.errors + self.ctrl.protocol_errors)

    def compare(self, seen):
        """Mismatches between the design's registers and the reference model."""
        fmap = self.reference.fmap
        problems = []
        expected = {
            "LOG_COUNT": len(fmap.log), "LOG_DROPPED": fmap.log_dropped,
            "SUPPRESSED": fmap.suppressed, "READ_ERR_COUNT": fmap.read_err_count,
            "READ_COUNT": fmap.read_count, "FAIL_COUNT": fmap.fail_count,
            "WRITE_ERR_COUNT": fmap.write_err_count,
        }
        # the capture is compared only in runs with a write error, because
        # what START does to an earlier capture is not stated
        if fmap.werr_first is not None:
            werr = fmap.werr_registers()
            for name, value in zip(("WERR_ADDR_LO", "WERR_ADDR_HI", "WERR_INFO"), werr):
                expected[name] = value
        for name, value in expected.items():
            if seen[name] != value:
                problems.append(f"{name}: expected {value}, seen {seen[name]}")
        for lane in range(72):
            if seen["DQ_COUNT"][lane] & 0xFFFF != fmap.dq_count[lane]:
                problems.append(f"DQ_COUNT{lane}: expected {fmap.dq_count[lane]}, "
                                f"seen {seen['DQ_COUNT'][lane]}")
        for col in range(128):
            if seen["COL_COUNT"][col] & 0xFFFF != fmap.col_count[col]:
                problems.append(f"COL_COUNT{col}: expected {fmap.col_count[col]}, "
                                f"seen {seen['COL_COUNT'][col]}")
        for entry in range(16):
            key = fmap.row_keys[entry]
            got = (seen["ROW_TABLE"][entry][0] & 0x807FFFFF,
                   seen["ROW_TABLE"][entry][1] & 0xFFFF)
            if key is None:
                want = (0, got[1])
                got = (got[0] & (1 << 31), got[1])
            else:
                want = (key | (1 << 31), fmap.row_fails[entry])
            if got != want:
                problems.append(f"row table {entry}: expected {want}, seen {got}")
        for index, record in enumerate(fmap.log):
            if index >= len(seen["LOG"]):
                break
            if seen["LOG"][index] != record.pack():
                problems.append(f"log {index}: expected {record}, "
                                f"seen {LogRecord.unpack(seen['LOG'][index])}")
        return problems

    def compare_resolved(self, seen):
        """compare(), once the model has matched the reads of unfenced read-only passes."""
        reference = self.reference

        def problems_of(fmap):
            reference.fmap = fmap
            return self.compare(seen)

        return reference.resolve(seen, problems_of)

    def compare_bitmap(self, words, overflow_count, status, irq_status):
        """Bitmap words, BITMAP_OVF, STATUS.BITMAP_OVERFLOW and IRQ BITMAP_OVF."""
        fmap = self.reference.fmap
        problems = []
        for j, want in enumerate(fmap.bitmap_registers()):
            if words[j] != want:
                problems.append(f"BITMAP{j}: expected {want:#010x}, seen {words[j]:#010x}")
        if overflow_count != fmap.bitmap_ovf:
            problems.append(f"BITMAP_OVF: expected {fmap.bitmap_ovf}, seen {overflow_count}")
        if status.bitmap_overflow != fmap.bitmap_overflow():
            problems.append(f"STATUS.BITMAP_OVERFLOW {status.bitmap_overflow}, expected "
                            f"{int(fmap.bitmap_overflow())}")
        if bool(irq_status & IRQ_BITMAP_OVF) != fmap.bitmap_overflow():
            problems.append(f"IRQ_STATUS {irq_status:#x}, BITMAP_OVF expected "
                            f"{int(fmap.bitmap_overflow())}")
        return problems

    def compare_classes(self, records):
        """Every log record after CLASSIFY, CLASS included, against the model."""
        fmap = self.reference.fmap
        fmap.classify()
        problems = []
        if len(records) != len(fmap.log):
            problems.append(f"{len(records)} records read, model has {len(fmap.log)}")
        for index, (value, record) in enumerate(zip(records, fmap.log)):
            seen = LogRecord.unpack(value)
            if value != record.pack():
                problems.append(f"log {index}: expected CLASS "
                                f"{CLASS_NAMES[record.fault_class]} {record}, seen CLASS "
                                f"{CLASS_NAMES[seen.fault_class]} {seen}")
        return problems
