# ============================================================================
# bira_ref.py : exhaustive repair search and repair register model
# ============================================================================

from itertools import combinations

BIT_INDEX_WIDTH = 6
ROW_ENTRY_WIDTH = 16
ROW_ENABLE = 15
COL_ENTRY_WIDTH = 8
COL_ENABLE = 7


# ----------------------------------------------------------------------------
# Analysis
# ----------------------------------------------------------------------------
def fault_cells(fault_map):
    """Failing cells (address, bit) of a map from address to failing bits."""
    cells = set()
    for addr, bits in fault_map.items():
        position = 0
        while bits >> position:
            if (bits >> position) & 1:
                cells.add((addr, position))
            position += 1
    return cells


def preference(rows, cols):
    """Sort key of a covering set: fewest spares, more rows, lowest sorted
    row addresses, then lowest sorted column indices."""
    return (len(rows) + len(cols), -len(rows), tuple(sorted(rows)), tuple(sorted(cols)))


def best_repair(fault_map, spare_rows, spare_cols):
    """Tries every set of at most spare_rows rows and spare_cols columns and
    returns the preferred covering set as (rows, cols), sorted, or None.

    Rows are drawn from the failing addresses and columns from the failing
    bits: a spare that covers no failing cell only adds to the count, so it
    is never in the preferred set.
    """
    cells = fault_cells(fault_map)
    addrs = sorted({addr for addr, _ in cells})
    bits = sorted({bit for _, bit in cells})
    col_sets = [cols for col_count in range(min(spare_cols, len(bits)) + 1) for cols in combinations(bits, col_count)]
    best = None
    for row_count in range(min(spare_rows, len(addrs)) + 1):
        for rows in combinations(addrs, row_count):
            # bits that some column must cover once these rows are chosen
            left = {bit for addr, bit in cells if addr not in rows}
            if len(left) > spare_cols:
                continue
            for cols in col_sets:
                if left.issubset(cols):
                    key = preference(rows, cols)
                    if best is None or key < best[0]:
                        best = (key, rows, cols)
    if best is None:
        return None
    return best[1], best[2]


def allocation_slots(repair, spare_rows, spare_cols):
    """Spare slots as the analysis reports them: chosen rows and columns in
    ascending order from slot 0, unused slots with enable and value zero."""
    rows, cols = repair if repair is not None else ((), ())
    row_slots = [(1, addr) for addr in sorted(rows)] + [(0, 0)] * (spare_rows - len(rows))
    col_slots = [(1, bit) for bit in sorted(cols)] + [(0, 0)] * (spare_cols - len(cols))
    return row_slots, col_slots


# ----------------------------------------------------------------------------
# Repair registers
# ----------------------------------------------------------------------------
def index_width(data_width):
    """CW, the stored width of a spare column's bit index: clog2(DW)."""
    return (data_width - 1).bit_length()


def copy_stage(stage):
    return {"rows": list(stage["rows"]), "cols": list(stage["cols"])}


class RepairModel:
    """Staging and active stages of every memory, the serial chain and the
    REPAIR_ROWS and REPAIR_COLS register layouts."""

    def __init__(self, num_mems, addr_width, data_width, spare_rows, spare_cols):
        self.num_mems = num_mems
        self.addr_width = addr_width
        self.data_width = data_width
        self.index_width = index_width(data_width)
        self.spare_rows = spare_rows
        self.spare_cols = spare_cols
        self.reset()

    def empty(self):
        return {"rows": [(0, 0)] * self.spare_rows, "cols": [(0, 0)] * self.spare_cols}

    def reset(self):
        self.staging = [self.empty() for _ in range(self.num_mems)]
        self.active = [self.empty() for _ in range(self.num_mems)]

    # chain, memory 0 nearest repair_so, rows then columns, LSB first, enable last
    def chain(self):
        bits = []
        for stage in self.staging:
            for enable, addr in stage["rows"]:
                bits += [(addr >> k) & 1 for k in range(self.addr_width)] + [enable]
            for enable, index in stage["cols"]:
                bits += [(index >> k) & 1 for k in range(self.index_width)] + [enable]
        return bits

    def set_chain(self, bits):
        position = 0

        def take(width):
            nonlocal position
            value = 0
            for k in range(width):
                value |= bits[position + k] << k
            position += width
            return value

        for stage in self.staging:
            stage["rows"] = [(0, 0)] * self.spare_rows
            for slot in range(self.spare_rows):
                addr = take(self.addr_width)
                stage["rows"][slot] = (take(1), addr)
            stage["cols"] = [(0, 0)] * self.spare_cols
            for slot in range(self.spare_cols):
                index = take(self.index_width)
                stage["cols"][slot] = (take(1), index)

    def chain_length(self):
        return self.num_mems * (self.spare_rows * (self.addr_width + 1) + self.spare_cols * (self.index_width + 1))

    def repair_so(self):
        bits = self.chain()
        return bits[0] if bits else 0

    # one clk edge
    def step(self, shift=0, si=0, bist_active=0, index=0, write=0, wdata=0, apply=0,
             mem=0, clear=0, load=0, commit=0, restore=0, alloc=None):
        """Every copy takes the stages as they were before the edge. The
        engine's strobes (clear, load, commit, restore) name memory mem and
        come one at a time, only while the BIST runs."""
        old_staging = [copy_stage(s) for s in self.staging]
        old_active = [copy_stage(a) for a in self.active]
        if shift and not bist_active and self.chain_length():
            bits = self.chain()
            self.set_chain(bits[1:] + [si])
        # a write replaces its fields after any shift of the same edge
        if write:
            memory, kind = index >> 1, index & 1
            if memory < self.num_mems:
                stage = self.staging[memory]
                if kind == 0:
                    stage["rows"] = self.rows_from_word(wdata)
                else:
                    stage["cols"] = self.cols_from_word(wdata)
        if apply:
            self.active = [copy_stage(s) for s in old_staging]
        if mem < self.num_mems:
            if clear:
                self.active[mem] = self.empty()
            if load:
                rows, cols = alloc
                self.active[mem] = {"rows": list(rows), "cols": list(cols)}
            if commit:
                self.staging[mem] = copy_stage(old_active[mem])
            if restore:
                self.active[mem] = copy_stage(old_staging[mem])

    def rows_from_word(self, word):
        mask = (1 << self.addr_width) - 1
        return [((word >> (slot * ROW_ENTRY_WIDTH + ROW_ENABLE)) & 1,
                 (word >> (slot * ROW_ENTRY_WIDTH)) & mask) for slot in range(self.spare_rows)]

    def cols_from_word(self, word):
        """Only the low CW bits of each index are kept."""
        mask = (1 << self.index_width) - 1
        return [((word >> (slot * COL_ENTRY_WIDTH + COL_ENABLE)) & 1,
                 (word >> (slot * COL_ENTRY_WIDTH)) & mask) for slot in range(self.spare_cols)]

    def rdata(self, index):
        memory, kind = index >> 1, index & 1
        if memory >= self.num_mems:
            return 0
        stage = self.staging[memory]
        word = 0
        if kind == 0:
            for slot, (enable, addr) in enumerate(stage["rows"]):
                word |= (enable << (slot * ROW_ENTRY_WIDTH + ROW_ENABLE)) | (addr << (slot * ROW_ENTRY_WIDTH))
        else:
            for slot, (enable, bit) in enumerate(stage["cols"]):
                word |= (enable << (slot * COL_ENTRY_WIDTH + COL_ENABLE)) | (bit << (slot * COL_ENTRY_WIDTH))
        return word

    def wdata_valid(self, index, word):
        """A column write is refused when an enabled column names bit DW or
        higher, judged on the whole six-bit field."""
        if index & 1 == 0:
            return 1
        for slot in range(self.spare_cols):
            enable = (word >> (slot * COL_ENTRY_WIDTH + COL_ENABLE)) & 1
            bit = (word >> (slot * COL_ENTRY_WIDTH)) & ((1 << BIT_INDEX_WIDTH) - 1)
            if enable and bit >= self.data_width:
                return 0
        return 1

    def ports(self):
        """Active stage per memory as ((row enable, address) per spare row,
        (column enable, index) per spare column)."""
        return [(list(a["rows"]), list(a["cols"])) for a in self.active]
