# ============================================================================
# fmap_unit_model.py : failure map counting and logging model
# ============================================================================

"""Transaction model of the failure map, one read at a time in return order.

Built from the interface specification, sections 4.2, 4.3 and 9, including
the row bitmap of 9.4 and the classifier of 9.5.
"""

LANES = 72
COLUMNS = 128
ROW_ENTRIES = 16
LOG_DEPTH = 256
MAX32 = 0xFFFFFFFF
MAX16 = 0xFFFF

KIND_DATA = 0
KIND_ERROR = 1

# Register offsets served by the failure map
LOG_COUNT = 0x0C0
LOG_DROPPED = 0x0C4
SUPPRESSED = 0x0C8
READ_ERR_COUNT = 0x0CC
WRITE_ERR_COUNT = 0x0D0
WERR_ADDR_LO = 0x0D4
WERR_ADDR_HI = 0x0D8
WERR_INFO = 0x0DC
BITMAP_OVF = 0x0F0
READ_COUNT = 0x0F4
FAIL_COUNT = 0x0F8
DQ_COUNT = 0x200
COL_COUNT = 0x400
ROW_KEY = 0x600
LOG_BASE = 0x1000
BITMAP_BASE = 0x4000

# Row bitmap
BITMAP_ROWS = 4096
BITMAP_WORDS = 1024
BANKS = 16
BANK_FULL = 16
LAST_ROW = 0x1FFFF

# Classes
CLASS_NONE = 0
CLASS_CELL = 1
CLASS_ROW = 2
CLASS_COLUMN = 3
CLASS_DQ = 4
CLASS_BANK = 5

# Addresses in the set that hold no register and read as zero
ZERO_OFFSETS = (0x320, 0x3FC, 0x680, 0x6FC)

# Bitmap words read after every scenario besides the words with a bit set
BITMAP_SAMPLE_WORDS = (0, 1, 2, 511, 512, 1023)

SCALAR_OFFSETS = (LOG_COUNT, LOG_DROPPED, SUPPRESSED, READ_ERR_COUNT, WRITE_ERR_COUNT,
                  WERR_ADDR_LO, WERR_ADDR_HI, WERR_INFO, BITMAP_OVF, READ_COUNT, FAIL_COUNT)


def unpack_phys(phys):
    return {
        "col": phys & 0x7F,
        "row": (phys >> 7) & 0x1FFFF,
        "bank": (phys >> 24) & 0x3,
        "bank_group": (phys >> 26) & 0x3,
        "rank": (phys >> 28) & 0x3,
    }


def row_key(phys):
    fields = unpack_phys(phys)
    return ((fields["rank"] << 21) | (fields["bank_group"] << 19) | (fields["bank"] << 17)
            | fields["row"])


def sat_inc(value, limit):
    return value + 1 if value < limit else value


def pack_record(record):
    """Section 9.1 layout, 256 bits."""
    word = record["type"] & 0x3
    word |= (record["resp"] & 0x3) << 2
    word |= (record["row_storm"] & 1) << 4
    word |= (record["col_storm"] & 1) << 5
    word |= (record["element"] & 0x3F) << 6
    word |= (record["op"] & 0x7) << 12
    word |= (record["iteration"] & 0x7FF) << 15
    word |= (record["class"] & 0x7) << 26
    word |= (record["address"] & 0x3FFFFFFF) << 32
    word |= (record["beat_mask"] & 0xFF) << 64
    word |= (record["dq_mask"] & ((1 << 72) - 1)) << 72
    word |= (record["storm_lanes"] & ((1 << 72) - 1)) << 144
    return word


class FmapModel:
    def __init__(self, lane_threshold=0, row_threshold=0, col_threshold=0, bitmap_rank=0,
                 bitmap_row_first=0):
        self.lane_threshold = lane_threshold
        self.row_threshold = row_threshold
        self.col_threshold = col_threshold
        self.bitmap_rank = bitmap_rank
        self.bitmap_row_first = bitmap_row_first
        self.log_full_events = 0
        self.write_error_events = 0
        self.bitmap_overflow_events = 0
        self.clear()

    # ------------------------------------------------------------------------
    # Run start and resets
    # ------------------------------------------------------------------------
    def clear(self):
        self.read_count = 0
        self.fail_count = 0
        self.read_err_count = 0
        self.dq_count = [0] * LANES
        self.col_count = [0] * COLUMNS
        self.storm_count = [0] * LANES
        self.masked = 0
        self.rows = []          # entry order, [key, fails]
        self.log = []           # packed records
        self.dropped = 0
        self.suppressed = 0
        self.write_err_count = 0
        self.werr = None        # (id, resp, addr) of the first write error
        self.bitmap = [0] * BITMAP_WORDS
        self.bank_rows = [0] * BANKS
        self.bitmap_ovf = 0
        self.bitmap_overflow = False

    # ------------------------------------------------------------------------
    # One returned read
    # ------------------------------------------------------------------------
    def read(self, kind, fail, resp, phys, element, op, iteration, beat_mask, dq_mask,
             lane_qual):
        self.read_count = sat_inc(self.read_count, MAX32)
        record = {"type": kind, "resp": resp, "row_storm": 0, "col_storm": 0,
                  "element": element, "op": op, "iteration": iteration, "class": 0,
                  "address": phys, "beat_mask": 0, "dq_mask": 0, "storm_lanes": 0}
        if kind == KIND_ERROR:
            self.read_err_count = sat_inc(self.read_err_count, MAX32)
            self._log(record)
            return
        if not fail:
            return

        self._bitmap(phys)

        # Step 1: counters
        self.fail_count = sat_inc(self.fail_count, MAX32)
        for lane in range(LANES):
            if (dq_mask >> lane) & 1:
                self.dq_count[lane] = sat_inc(self.dq_count[lane], MAX16)
        col = unpack_phys(phys)["col"]
        col_before = self.col_count[col]
        self.col_count[col] = sat_inc(col_before, MAX16)

        # Step 2: lane storms
        masked_before = self.masked
        new_lanes = 0
        for lane in range(LANES):
            if (lane_qual >> lane) & 1 and not (masked_before >> lane) & 1:
                self.storm_count[lane] += 1
                if self.lane_threshold and self.storm_count[lane] == self.lane_threshold:
                    new_lanes |= 1 << lane
        self.masked |= new_lanes

        # Step 3: row table
        key = row_key(phys)
        row_before = False
        row_new = False
        entry = next((e for e in self.rows if e[0] == key), None)
        if entry is not None:
            before = entry[1]
            entry[1] = sat_inc(before, MAX16)
            if self.row_threshold:
                row_before = before >= self.row_threshold
                row_new = entry[1] == self.row_threshold
        elif len(self.rows) < ROW_ENTRIES:
            self.rows.append([key, 1])
            row_new = self.row_threshold == 1

        # Step 4: column storm
        col_storm_before = False
        col_new = False
        if self.col_threshold:
            col_storm_before = col_before >= self.col_threshold
            col_new = self.col_count[col] == self.col_threshold

        # Step 5: logging decision
        unmasked = dq_mask & ~masked_before
        logged = (new_lanes != 0 or row_new or col_new
                  or (unmasked != 0 and not row_before and not col_storm_before))
        if logged:
            record.update({"row_storm": int(row_new), "col_storm": int(col_new),
                           "beat_mask": beat_mask, "dq_mask": dq_mask,
                           "storm_lanes": new_lanes})
            self._log(record)
        else:
            self.suppressed = sat_inc(self.suppressed, MAX32)

    def _bitmap(self, phys):
        fields = unpack_phys(phys)
        first = self.bitmap_row_first
        last = min(first + BITMAP_ROWS - 1, LAST_ROW)
        if fields["rank"] != self.bitmap_rank or not first <= fields["row"] <= last:
            self.bitmap_ovf = sat_inc(self.bitmap_ovf, MAX32)
            if not self.bitmap_overflow:
                self.bitmap_overflow = True
                self.bitmap_overflow_events += 1
            return
        bank = (fields["bank_group"] << 2) | fields["bank"]
        position = (fields["row"] - first) * BANKS + bank
        word, bit = divmod(position, 64)
        if not (self.bitmap[word] >> bit) & 1:
            self.bitmap[word] |= 1 << bit
            self.bank_rows[bank] += 1

    def _log(self, record):
        if len(self.log) < LOG_DEPTH:
            self.log.append(pack_record(record))
            if len(self.log) == LOG_DEPTH:
                self.log_full_events += 1
        else:
            self.dropped = sat_inc(self.dropped, MAX32)

    # ------------------------------------------------------------------------
    # Classifier
    # ------------------------------------------------------------------------
    def record_class(self, word):
        if word & 0x3 != KIND_DATA:
            return CLASS_NONE
        phys = (word >> 32) & 0x3FFFFFFF
        fields = unpack_phys(phys)
        dq_mask = (word >> 72) & ((1 << LANES) - 1)
        if self.lane_threshold and dq_mask & ~self.masked == 0:
            return CLASS_DQ
        if self.col_threshold and self.col_count[fields["col"]] >= self.col_threshold:
            return CLASS_COLUMN
        key = row_key(phys)
        entry = next((e for e in self.rows if e[0] == key), None)
        if self.row_threshold and entry is not None and entry[1] >= self.row_threshold:
            return CLASS_ROW
        bank = (fields["bank_group"] << 2) | fields["bank"]
        if fields["rank"] == self.bitmap_rank and self.bank_rows[bank] >= BANK_FULL:
            return CLASS_BANK
        return CLASS_CELL

    def classify(self):
        for index, word in enumerate(self.log):
            self.log[index] = (word & ~(0x7 << 26)) | (self.record_class(word) << 26)

    def classes(self):
        return [(word >> 26) & 0x7 for word in self.log]

    # ------------------------------------------------------------------------
    # Write error responses
    # ------------------------------------------------------------------------
    def write_error(self, bist_id, resp, addr):
        if resp == 0:
            return
        self.write_err_count = sat_inc(self.write_err_count, MAX32)
        if self.werr is None:
            self.werr = (bist_id, resp, addr)
            self.write_error_events += 1

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------
    @property
    def log_full(self):
        return len(self.log) == LOG_DEPTH

    def register(self, offset):
        if offset == LOG_COUNT:
            return len(self.log)
        if offset == LOG_DROPPED:
            return self.dropped
        if offset == SUPPRESSED:
            return self.suppressed
        if offset == READ_ERR_COUNT:
            return self.read_err_count
        if offset == WRITE_ERR_COUNT:
            return self.write_err_count
        if offset in (WERR_ADDR_LO, WERR_ADDR_HI, WERR_INFO):
            if self.werr is None:
                return 0
            bist_id, resp, addr = self.werr
            if offset == WERR_ADDR_LO:
                return addr & MAX32
            if offset == WERR_ADDR_HI:
                return (addr >> 32) & 0xFF
            return bist_id | (resp << 8) | (1 << 31)
        if offset == BITMAP_OVF:
            return self.bitmap_ovf
        if offset == READ_COUNT:
            return self.read_count
        if offset == FAIL_COUNT:
            return self.fail_count
        if DQ_COUNT <= offset < DQ_COUNT + 4 * LANES:
            return self.dq_count[(offset - DQ_COUNT) // 4]
        if COL_COUNT <= offset < COL_COUNT + 4 * COLUMNS:
            return self.col_count[(offset - COL_COUNT) // 4]
        if ROW_KEY <= offset < ROW_KEY + 8 * ROW_ENTRIES:
            index = (offset - ROW_KEY) // 8
            if index >= len(self.rows):
                return 0
            key, fails = self.rows[index]
            return fails if offset % 8 == 4 else key | (1 << 31)
        if LOG_BASE <= offset < LOG_BASE + 32 * LOG_DEPTH:
            index = (offset - LOG_BASE) // 32
            word = (offset % 32) // 4
            if index >= len(self.log):
                return None     # undefined
            return (self.log[index] >> (32 * word)) & MAX32
        if BITMAP_BASE <= offset < BITMAP_BASE + 8 * BITMAP_WORDS:
            index = (offset - BITMAP_BASE) // 4
            return (self.bitmap[index // 2] >> (32 * (index % 2))) & MAX32
        return 0

    def register_offsets(self):
        """Every offset with a defined value."""
        offsets = list(SCALAR_OFFSETS) + list(ZERO_OFFSETS)
        offsets += [DQ_COUNT + 4 * lane for lane in range(LANES)]
        offsets += [COL_COUNT + 4 * col for col in range(COLUMNS)]
        offsets += [ROW_KEY + 4 * word for word in range(2 * ROW_ENTRIES)]
        offsets += [LOG_BASE + 4 * word for word in range(8 * len(self.log))]
        offsets += self.bitmap_offsets()
        return offsets

    def bitmap_offsets(self):
        """Both halves of every word with a bit set, and a few fixed words."""
        words = sorted(set(BITMAP_SAMPLE_WORDS)
                       | {index for index, word in enumerate(self.bitmap) if word})
        return [BITMAP_BASE + 8 * word + 4 * half for word in words for half in range(2)]

    # ------------------------------------------------------------------------
    # Record fields, for checks on the stimulus
    # ------------------------------------------------------------------------
    def storm_lane_counts(self):
        """Number of new storm lanes in each logged record."""
        return [bin((word >> 144) & ((1 << 72) - 1)).count("1") for word in self.log]

    def row_storm_records(self):
        return sum((word >> 4) & 1 for word in self.log)

    def col_storm_records(self):
        return sum((word >> 5) & 1 for word in self.log)
