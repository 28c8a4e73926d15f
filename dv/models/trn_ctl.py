# ============================================================================
# trn_ctl.py : DDR4 controller model on the controller-side DFI
# ============================================================================

import random
from collections import deque

from trn_phy import (ADDR_W, BEATS, BITS, M576, NEVER, PHASE_DATA_W, PHASE_MASK_W, PHASES,
                     RANKS, Timing)

CTL_PORTS = {
    "cs_n": "ctl_dfi_cs_n", "act_n": "ctl_dfi_act_n", "address": "ctl_dfi_address",
    "bank": "ctl_dfi_bank", "bg": "ctl_dfi_bg", "cke": "ctl_dfi_cke", "odt": "ctl_dfi_odt",
    "reset_n": "ctl_dfi_reset_n", "wrdata_en": "ctl_dfi_wrdata_en",
    "wrdata": "ctl_dfi_wrdata", "wrdata_mask": "ctl_dfi_wrdata_mask",
    "rddata_en": "ctl_dfi_rddata_en", "rddata": "ctl_dfi_rddata",
    "rddata_valid": "ctl_dfi_rddata_valid", "init_start": "ctl_dfi_init_start",
    "init_complete": "ctl_dfi_init_complete", "ctrlupd_req": "ctl_dfi_ctrlupd_req",
    "ctrlupd_type": "ctl_dfi_ctrlupd_type", "ctrlupd_ack": "ctl_dfi_ctrlupd_ack",
    "phyupd_req": "ctl_dfi_phyupd_req", "phyupd_type": "ctl_dfi_phyupd_type",
    "phyupd_ack": "ctl_dfi_phyupd_ack", "phymstr_req": "ctl_dfi_phymstr_req",
    "phymstr_cs_state": "ctl_dfi_phymstr_cs_state",
    "phymstr_state_sel": "ctl_dfi_phymstr_state_sel", "phymstr_type": "ctl_dfi_phymstr_type",
    "phymstr_ack": "ctl_dfi_phymstr_ack",
}

DESELECT_CS = 0xFFFF
ACT_N_IDLE  = 0xF
CKE_ALL     = 0xFFFF
RESET_N_ALL = 0xF

# grant behaviour
GRANT_ACK, GRANT_REFUSE, GRANT_LATE = "ack", "refuse", "late"

# request types and the refreshes postponed at their ack
TRAINING_TYPE    = 3
WINDOW_TYPE      = 0
WINDOW_POSTPONED = 7
NEVER_OVER       = 1 << 30


class BankState:
    __slots__ = ("row", "act", "pre", "read", "write_end")

    def __init__(self):
        self.row = None
        self.act = NEVER
        self.pre = NEVER
        self.read = NEVER
        self.write_end = NEVER


class RankState:
    def __init__(self):
        self.banks = {(bg, ba): BankState() for bg in range(4) for ba in range(4)}
        self.last_read = NEVER
        self.last_read_bg = None
        self.last_write = NEVER
        self.last_write_bg = None
        self.last_write_end = NEVER
        self.last_write_end_bg = None
        self.last_ref = NEVER


class Transaction:
    __slots__ = ("write", "rank", "bg", "bank", "row", "column", "data", "issued")

    def __init__(self, write, rank, bg, bank, row, column, data=None):
        self.write = write
        self.rank = rank
        self.bg = bg
        self.bank = bank
        self.row = row
        self.column = column
        self.data = data
        self.issued = None

    @property
    def key(self):
        return (self.rank, self.bg, self.bank, self.row, self.column)


class CtlModel:
    """Mission DFI controller: random reads and writes with a data
    scoreboard, refresh with postponement, and the PHY-master handshake.

    Commands are placed in any phase as soon as DDR4 timing allows. Rows 1
    to 4 of every bank are used, so the training row (row 0) is never touched.
    """

    def __init__(self, dut, clock, reset=None, timing=None, seed=1, ranks=(0,),
                 initial_debt=0, postpone=0):
        self.dut = dut
        self.clock = clock
        self.reset = reset
        self.timing = timing or Timing()
        self.rng = random.Random(seed * 104729 + 3)
        self.port = {name: getattr(dut, port) for name, port in CTL_PORTS.items()}
        self.ranks_used = list(ranks)
        self.present = sum(1 << r for r in ranks)
        self.state = [RankState() for _ in range(RANKS)]
        self.cycle = 0
        self.running = False
        self.errors = []
        self.max_errors = 50

        # traffic
        self.traffic = False
        self.write_share = 0.5
        self.rows = (1, 2, 3, 4)
        self.columns = tuple(range(0, 64, 8))
        self.queue = deque()
        self.shadow = {}
        self.expected = deque()
        self.schedule = {}
        self.reads_returned = 0
        self.read_errors = 0
        self.reads_issued = 0
        self.writes_issued = 0
        self.use_mask = False
        self.read_log = []
        self.write_enable_cycles = []

        # refresh
        self.refresh_enabled = True
        self.postpone = postpone
        self.debt = [initial_debt] * RANKS
        self.interval_start = 0
        self.refreshes = 0
        self.suspended = False

        # PHY-master handshake
        self.grant_mode = GRANT_ACK
        self.ack_delay = 0
        self.drain_ops = 0
        self.drain_write_last = False
        self.drain_writes = []
        self.grant_postponed = None
        self.ack = 0
        self.master = "idle"
        self.request_type = None
        self.grants = []
        self.handbacks = []
        self.requests = []
        self.drain_left = 0
        self.ack_at = None
        self.quiet_until = 0
        self.rogue = None
        self.rogue_done = []
        self.late_until = None
        self.untaken = []
        self.untaken_hold = 0

        # update interfaces
        self.ctrlupd_period = 0
        self.ctrlupd_state = 0
        self.ctrlupd_count = 0
        self.phyupd_ack = 0
        self.phyupd_count = 0

        self.driven = {}
        self.idle_cycles = 0
        self.last_command_cycle = NEVER

    # ------------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------------
    def error(self, text):
        if len(self.errors) < self.max_errors:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def drive(self, name, value):
        if self.driven.get(name) != value:
            self.port[name].value = value
            self.driven[name] = value

    def start(self):
        import cocotb
        self.drive_idle()
        self.running = True
        return cocotb.start_soon(self._run())

    def drive_idle(self):
        self.driven = {}
        for name, value in (("cs_n", DESELECT_CS), ("act_n", ACT_N_IDLE), ("address", 0),
                            ("bank", 0), ("bg", 0), ("cke", CKE_ALL), ("odt", 0),
                            ("reset_n", RESET_N_ALL), ("wrdata_en", 0), ("wrdata", 0),
                            ("wrdata_mask", 0), ("rddata_en", 0), ("init_start", 0),
                            ("ctrlupd_req", 0), ("ctrlupd_type", 0), ("phyupd_ack", 0),
                            ("phymstr_ack", 0)):
            self.drive(name, value)

    def reset_state(self):
        """The controller is re-initialized with the block: transfers in flight
        are dropped and every bank is taken as precharged."""
        self.state = [RankState() for _ in range(RANKS)]
        self.queue.clear()
        self.expected.clear()
        self.schedule.clear()
        self.shadow.clear()
        self.master = "idle"
        self.ack = 0
        self.ctrlupd_state = 0
        self.phyupd_ack = 0
        self.drive_idle()

    def idle(self):
        return not self.queue and not self.expected and not self.schedule

    def add(self, write, rank=None, bg=None, bank=None, row=None, column=None):
        rng = self.rng
        rank = self.rng.choice(self.ranks_used) if rank is None else rank
        bg = rng.randrange(4) if bg is None else bg
        bank = rng.randrange(4) if bank is None else bank
        row = rng.choice(self.rows) if row is None else row
        column = rng.choice(self.columns) if column is None else column
        data = rng.getrandbits(BEATS * BITS) if write else None
        self.queue.append(Transaction(write, rank, bg, bank, row, column, data))

    def _drain_transaction(self):
        """Column commands issued after the request is seen: reads of written
        data, the last one a write when drain_write_last is set, each to a
        bank that is open if there is one."""
        write = self.drain_write_last and self.drain_left == 1
        open_keys = [(r, bg, ba, bank.row) for r in self.ranks_used
                     for (bg, ba), bank in self.state[r].banks.items() if bank.row is not None]
        written = [key for key in self.shadow if key[:4] in open_keys] or list(self.shadow)
        if write or not written:
            rank, bg, bank, row = open_keys[0] if open_keys else \
                (self.ranks_used[0], 0, 0, self.rows[0])
            column = self.rng.choice(self.columns)
            txn = Transaction(True, rank, bg, bank, row, column,
                              self.rng.getrandbits(BEATS * BITS))
            self.drain_writes.append(txn.key)
        else:
            txn = Transaction(False, *self.rng.choice(written))
        txn.issued = "drain"
        return txn

    def _random_transaction(self):
        written = [key for key in self.shadow if key[0] in self.ranks_used]
        if written and self.rng.random() >= self.write_share:
            key = self.rng.choice(written)
            self.add(False, *key)
        else:
            self.add(True)

    # ------------------------------------------------------------------------
    # Timing
    # ------------------------------------------------------------------------
    def _earliest(self, kind, txn=None, rank=None):
        t = self.timing
        if txn is not None:
            rank = txn.rank
        state = self.state[rank]
        floor = state.last_ref + t.t_rfc
        if kind == "ACT":
            bank = state.banks[(txn.bg, txn.bank)]
            return max(floor, bank.pre + t.t_rp)
        if kind == "PRE":
            bank = state.banks[(txn.bg, txn.bank)]
            return max(floor, bank.act + t.t_ras, bank.read + t.t_rtp, bank.write_end + t.t_wr)
        if kind == "PREA":
            return max([floor] + [max(b.act + t.t_ras, b.read + t.t_rtp, b.write_end + t.t_wr)
                                  for b in state.banks.values() if b.row is not None])
        if kind == "REF":
            return max([floor] + [b.pre + t.t_rp for b in state.banks.values()])
        bank = state.banks[(txn.bg, txn.bank)]
        base = max(floor, bank.act + t.t_rcd)

        # the data bus is shared by the ranks: a burst and two CK of rank switch
        last_read = max(s.last_read for s in self.state)
        last_write = max(s.last_write for s in self.state)
        if kind == "RD":
            tccd = t.t_ccd_l if state.last_read_bg == txn.bg else t.t_ccd_s
            twtr = t.t_wtr_l if state.last_write_end_bg == txn.bg else t.t_wtr_s
            return max(base, state.last_read + tccd, state.last_write_end + twtr,
                       last_read + 6, last_write + t.cwl + 4 + 2 - t.cl,
                       last_write + t.t_phy_wrlat + 6 - t.t_rddata_en)
        tccd = t.t_ccd_l if state.last_write_bg == txn.bg else t.t_ccd_s
        return max(base, state.last_write + tccd, state.last_read + t.cl + 4 + 2 - t.cwl,
                   last_write + 6, last_read + t.cl + 4 + 2 - t.cwl)

    # ------------------------------------------------------------------------
    # Command choice for this cycle
    # ------------------------------------------------------------------------
    def _choose(self, cycle):
        """(kind, rank, txn, phase) of the command to issue this cycle, or None."""
        now = cycle * PHASES
        horizon = now + PHASES - 1

        def fits(earliest):
            if earliest > horizon:
                return None
            low = max(0, earliest - now)
            return self.rng.randint(low, PHASES - 1)

        # Refresh first, but never while the block owns the DFI or in the cycle
        # the ack falls, where the block would drop the REF. One that falls due
        # in a window stays postponed until after the hand-back.
        if self.refresh_enabled and not self.suspended and self.master != "owned" and \
                cycle > self.quiet_until:
            for rank in self.ranks_used:
                if self.debt[rank] > self.postpone or (self.master == "drain" and
                                                       self.debt[rank] > self._grant_limit()):
                    state = self.state[rank]
                    if any(b.row is not None for b in state.banks.values()):
                        phase = fits(self._earliest("PREA", rank=rank))
                        return ("PREA", rank, None, phase) if phase is not None else None
                    phase = fits(self._earliest("REF", rank=rank))
                    return ("REF", rank, None, phase) if phase is not None else None

        if self.master == "drain":
            if self.drain_left > 0:
                if not self.queue or self.queue[0].issued != "drain":
                    self.queue.appendleft(self._drain_transaction())
                txn = self.queue[0]
                bank = self.state[txn.rank].banks[(txn.bg, txn.bank)]
                if bank.row is None:
                    kind = "ACT"
                elif bank.row != txn.row:
                    kind = "PRE"
                else:
                    kind = "WR" if txn.write else "RD"
                phase = fits(self._earliest(kind, txn))
                return (kind, txn.rank, txn, phase) if phase is not None else None
            for rank in self.ranks_used:
                if any(b.row is not None for b in self.state[rank].banks.values()):
                    phase = fits(self._earliest("PREA", rank=rank))
                    return ("PREA", rank, None, phase) if phase is not None else None
            return None

        if self.master != "idle" or not self.traffic or cycle <= self.quiet_until:
            return None
        if not self.queue:
            self._random_transaction()
        txn = self.queue[0]
        bank = self.state[txn.rank].banks[(txn.bg, txn.bank)]
        if bank.row is None:
            kind = "ACT"
        elif bank.row != txn.row:
            kind = "PRE"
        else:
            kind = "WR" if txn.write else "RD"
        phase = fits(self._earliest(kind, txn))
        return (kind, txn.rank, txn, phase) if phase is not None else None

    def _issue(self, cycle, choice):
        kind, rank, txn, phase = choice
        t = self.timing
        ck = cycle * PHASES + phase
        state = self.state[rank]
        act_n = 1
        bank_index = bg = 0
        if kind == "ACT":
            act_n = 0
            address = txn.row
            bg, bank_index = txn.bg, txn.bank
            bank = state.banks[(bg, bank_index)]
            bank.row = txn.row
            bank.act = ck
        elif kind in ("PRE", "PREA"):
            address = 0b010 << 14
            if kind == "PREA":
                address |= 1 << 10
                targets = list(state.banks.values())
            else:
                bg, bank_index = txn.bg, txn.bank
                targets = [state.banks[(bg, bank_index)]]
            for bank in targets:
                if bank.row is not None:
                    bank.row = None
                    bank.pre = ck
        elif kind == "REF":
            address = 0b001 << 14
            state.last_ref = ck
            self.debt[rank] -= 1
            self.refreshes += 1
        else:
            bg, bank_index = txn.bg, txn.bank
            address = (0b100 if kind == "WR" else 0b101) << 14 | 1 << 12 | txn.column
            bank = state.banks[(bg, bank_index)]
            if kind == "RD":
                state.last_read = ck
                state.last_read_bg = bg
                bank.read = ck
                self._place(ck + t.t_rddata_en, None)
                self.expected.append((txn.key, self.shadow.get(txn.key), cycle))
                self.reads_issued += 1
            else:
                state.last_write = ck
                state.last_write_bg = bg
                state.last_write_end = ck + t.cwl + 4
                state.last_write_end_bg = bg
                bank.write_end = state.last_write_end
                self._place(ck + t.t_phy_wrlat, txn.data)
                self.shadow[txn.key] = txn.data
                self.writes_issued += 1
            self.queue.popleft()
            if self.master == "drain":
                self.drain_left -= 1
        self._command(cycle, phase, rank, act_n, address, bank_index, bg)

    def _command(self, cycle, phase, rank, act_n, address, bank_index, bg):
        cs_n = DESELECT_CS & ~(1 << (phase * RANKS + rank))
        self.drive("cs_n", cs_n)
        self.drive("act_n", ACT_N_IDLE & ~((1 - act_n) << phase))
        self.drive("address", address << (phase * ADDR_W))
        self.drive("bank", bank_index << (phase * 2))
        self.drive("bg", bg << (phase * 2))
        self.last_command_cycle = cycle

    def _place(self, start_ck, data):
        cycle, phase = divmod(start_ck, PHASES)
        for offset, bits in ((0, (0xF << phase) & 0xF), (1, 0xF >> (PHASES - phase))):
            if not bits:
                continue
            entry = self.schedule.setdefault(cycle + offset, [0, 0, 0, 0])
            if data is None:
                if entry[3] & bits:
                    self.error("controller model read enables collide")
                entry[3] |= bits
            else:
                if entry[0] & bits:
                    self.error("controller model write enables collide")
                entry[0] |= bits
                if offset == 0:
                    entry[1] |= (data << (phase * PHASE_DATA_W)) & M576
                else:
                    entry[1] |= data >> ((PHASES - phase) * PHASE_DATA_W)

    # ------------------------------------------------------------------------
    # Cycle loop
    # ------------------------------------------------------------------------
    async def _run(self):
        from cocotb.triggers import RisingEdge
        port = self.port
        valid_handle = port["rddata_valid"]
        request_handle = port["phymstr_req"]
        while self.running:
            await RisingEdge(self.clock)
            self.cycle += 1
            cycle = self.cycle
            if self.reset is not None and not int(self.reset.value):
                continue

            # read returns
            valid = int(valid_handle.value)
            if valid:
                self._return(cycle, valid)

            # refresh interval
            if not self.suspended and (cycle - self.interval_start) * PHASES % \
                    self.timing.t_refi < PHASES and cycle > self.interval_start:
                for rank in self.ranks_used:
                    self.debt[rank] += 1
                    if self.debt[rank] > 9:
                        self.error(f"controller model owes {self.debt[rank]} refreshes "
                                   f"on rank {rank}")

            # PHY-master handshake
            request = int(request_handle.value)
            self._master(cycle, request)

            # command of this cycle
            choice = None
            if self.master == "owned" and self.rogue and self.rogue[0] <= cycle:
                self._rogue(cycle)
            else:
                choice = self._choose(cycle)
                if choice is not None and choice[3] is not None:
                    self._issue(cycle, choice)
                elif self.driven.get("cs_n") != DESELECT_CS:
                    self.drive("cs_n", DESELECT_CS)
                    self.drive("act_n", ACT_N_IDLE)

            # data enables of this cycle
            entry = self.schedule.pop(cycle, None)
            if entry is not None:
                self.drive("wrdata_en", entry[0])
                if entry[0]:
                    self.write_enable_cycles.append(cycle)
                    self.drive("wrdata", entry[1])
                    self.drive("wrdata_mask", entry[2])
                self.drive("rddata_en", entry[3])
            else:
                if self.driven.get("wrdata_en"):
                    self.drive("wrdata_en", 0)
                if self.driven.get("rddata_en"):
                    self.drive("rddata_en", 0)

            # update interfaces
            if self.ctrlupd_period or self.ctrlupd_state or self.phyupd_ack or cycle & 15 == 0:
                self._updates(cycle)

    def _return(self, cycle, valid):
        if valid != 0xF:
            self.error(f"rddata_valid {valid:#x}, not a whole burst")
        data = int(self.port["rddata"].value)
        self.reads_returned += 1
        if not self.expected:
            self.error("read data with no read outstanding")
            return
        key, want, issued = self.expected.popleft()
        self.read_log.append((issued, cycle))
        if want is not None and data != want:
            self.read_errors += 1
            diff = data ^ want
            lanes = 0
            for beat in range(BEATS):
                lanes |= (diff >> (beat * BITS)) & ((1 << BITS) - 1)
            self.error(f"read of {key} issued in cycle {issued}: DQ {lanes:#020x} differ")

    def _master(self, cycle, request):
        t_state = self.master
        if t_state == "idle":
            if request:
                self.requests.append(cycle)
                self.request_type = int(self.port["phymstr_type"].value)
                if self.grant_mode in (GRANT_REFUSE, GRANT_LATE):
                    self.master = "refusing"
                    return
                self.master = "drain"
                self.drain_left = self.drain_ops
                self.ack_at = None
        elif t_state == "drain":
            if not request:
                self.master = "idle"
                return
            open_banks = any(b.row is not None for r in self.ranks_used
                             for b in self.state[r].banks.values())
            over = any(self.debt[r] > self._grant_limit() for r in self.ranks_used)
            settled = self._settled(cycle)
            if not open_banks and not over and settled and \
                    (self.drain_left <= 0 or not self.queue):
                if self.ack_at is None:
                    self.ack_at = cycle + self.ack_delay
                if cycle >= self.ack_at:
                    self.drive("phymstr_ack", 1)
                    self.ack = 1
                    self.master = "owned"
                    self.grants.append(cycle)
                    if self.request_type == TRAINING_TYPE:
                        self.suspended = True
        elif t_state == "owned":
            if not request and cycle <= self.grants[-1] + 2:
                self._untaken(cycle)
            elif not request:
                self.drive("phymstr_ack", 0)
                self.ack = 0
                self.master = "idle"
                self.handbacks.append(cycle)
                self.quiet_until = cycle
                if self.request_type == TRAINING_TYPE:
                    self.suspended = False
                    self.interval_start = cycle
                    for rank in self.ranks_used:
                        self.debt[rank] = 0
                    # the block precharged and refreshed every rank
                    for rank in range(RANKS):
                        for bank in self.state[rank].banks.values():
                            bank.row = None
        elif t_state == "refusing":
            if not request:
                self.master = "late" if self.grant_mode == GRANT_LATE else "idle"
                self.late_until = cycle + self.ack_delay
                if self.grant_mode == GRANT_LATE:
                    self.drive("phymstr_ack", 1)
            return
        elif t_state == "late":
            if cycle >= self.late_until:
                self.drive("phymstr_ack", 0)
                self.master = "idle"

    def _grant_limit(self):
        """Refreshes that may be postponed at the ack of the pending request."""
        if self.request_type == WINDOW_TYPE:
            return WINDOW_POSTPONED
        if self.request_type == TRAINING_TYPE and self.grant_postponed is not None:
            return self.grant_postponed
        return NEVER_OVER

    def _untaken(self, cycle):
        """phymstr_req low in the first cycle of the ack or the cycle after:
        the grant was not taken, so the refreshes postponed before the ack are
        still owed. With untaken_hold the ack stays high that many cycles."""
        self.untaken.append(cycle)
        self.suspended = False
        if self.untaken_hold:
            self.master = "late"
            self.late_until = cycle + self.untaken_hold
            return
        self.drive("phymstr_ack", 0)
        self.ack = 0
        self.master = "idle"

    def _settled(self, cycle):
        """Every command issued is complete: tRFC after REF, tRP after PRE."""
        t = self.timing
        now = cycle * PHASES
        for rank in self.ranks_used:
            state = self.state[rank]
            if now < state.last_ref + t.t_rfc:
                return False
            if any(now < bank.pre + t.t_rp for bank in state.banks.values()):
                return False
        return True

    def _rogue(self, cycle):
        """One command (and optionally a write enable) driven while the block
        owns the DFI; it must be dropped."""
        _, kind, rank, phase, address = self.rogue
        self.rogue = None
        self.rogue_done.append(cycle)
        if kind == "ACT":
            self._command(cycle, phase, rank, 0, address, 0, 0)
        elif kind == "WRDATA":
            self.schedule.setdefault(cycle, [0, 0, 0, 0])
            self.schedule[cycle][0] |= 0xF
            self.schedule[cycle][1] = self.rng.getrandbits(BEATS * BITS)
        else:
            self._command(cycle, phase, rank, 1, address, 0, 0)

    def _updates(self, cycle):
        port = self.port
        if self.ctrlupd_period:
            if self.ctrlupd_state == 0 and cycle % self.ctrlupd_period == 0:
                self.drive("ctrlupd_type", self.rng.randrange(4))
                self.drive("ctrlupd_req", 1)
                self.ctrlupd_state = 1
                self.ctrlupd_since = cycle
            elif self.ctrlupd_state == 1 and (int(port["ctrlupd_ack"].value) or
                                              cycle - self.ctrlupd_since > 64):
                self.drive("ctrlupd_req", 0)
                self.ctrlupd_state = 2
                self.ctrlupd_count += 1
            elif self.ctrlupd_state == 2 and not int(port["ctrlupd_ack"].value):
                self.ctrlupd_state = 0
        request = int(port["phyupd_req"].value)
        if request != self.phyupd_ack:
            self.drive("phyupd_ack", request)
            self.phyupd_ack = request
            if request:
                self.phyupd_count += 1
