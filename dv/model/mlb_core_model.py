# =============================================================================
# mlb_core_model.py : testbench MAC core with scan chains
# =============================================================================
"""Cycle model of the testbench core (dv/tb/mlb_tb_core.sv).

The core is a multiply-accumulate pipeline in which every flop is a scan
cell. Flops are numbered in this order:

=========  ================  ===========================================
Flops      Name              Capture value
=========  ================  ===========================================
a          a[0..W-1]         func_in[W-1:0]
b          b[0..W-1]         func_in[2W-1:W]
p          p[0..2W-1]        a * b, 2W bits
acc        acc[0..2W-1]      acc + p, modulo 2^(2W)
x0, x1     x0, x1            x_source[0], x_source[1] (no fanout)
pad        pad[0..]          own value (hold)
=========  ================  ===========================================

Flop f sits in chain f mod NUM_CHAINS at cell f div NUM_CHAINS. Cell 0 is
next to scan_in and cell CHAIN_LENGTH-1 drives scan_out. Bits of func_in at
or above NUM_FUNC_IN read zero, and func_out is acc zero-extended or
truncated to NUM_FUNC_OUT bits.

Every value is held as a (value, known) pair of integers. An unknown bit has
value zero and known zero. The arithmetic is as pessimistic as a four-state
simulator: one unknown operand bit makes every bit of a product or a sum
unknown.
"""

from dataclasses import dataclass


# =============================================================================
# Configuration
# =============================================================================

@dataclass
class CoreConfig:
    num_chains: int
    chain_length: int
    width: int = 16
    num_func_in: int = 32
    num_func_out: int = 32
    fault: tuple | None = None
    x_values: tuple | None = None


class CoreLayout:
    def __init__(self, core: CoreConfig):
        width = core.width
        self.num_chains = core.num_chains
        self.chain_length = core.chain_length
        self.width = width
        self.num_cells = core.num_chains * core.chain_length
        self.a_lsb = 0
        self.b_lsb = width
        self.p_lsb = 2 * width
        self.acc_lsb = 4 * width
        self.x0_index = 6 * width
        self.x1_index = 6 * width + 1
        self.num_used = 6 * width + 2
        if self.num_cells < self.num_used:
            raise ValueError(
                f"{self.num_cells} scan cells cannot hold {self.num_used} flops")

    def position(self, flop):
        return flop % self.num_chains, flop // self.num_chains

    def flop(self, chain, cell):
        return cell * self.num_chains + chain


def core_chain_map(core: CoreConfig) -> dict:
    layout = CoreLayout(core)
    width = core.width
    names = []
    names += [f"a[{i}]" for i in range(width)]
    names += [f"b[{i}]" for i in range(width)]
    names += [f"p[{i}]" for i in range(2 * width)]
    names += [f"acc[{i}]" for i in range(2 * width)]
    names += ["x0", "x1"]
    names += [f"pad[{i}]" for i in range(layout.num_cells - layout.num_used)]
    return {name: layout.position(flop) for flop, name in enumerate(names)}


def x_chains(core: CoreConfig) -> set:
    layout = CoreLayout(core)
    return {layout.position(layout.x0_index)[0],
            layout.position(layout.x1_index)[0]}


# =============================================================================
# Core state
# =============================================================================

class CoreModel:
    """Scan cells of the core, in flop order, as one integer pair."""

    def __init__(self, core: CoreConfig, reset: bool = False):
        self.core = core
        self.layout = CoreLayout(core)
        self.all_cells = (1 << self.layout.num_cells) - 1
        self.row_mask = (1 << core.num_chains) - 1
        self.tail_shift = (core.chain_length - 1) * core.num_chains
        self.value = 0
        self.known = 0
        if reset:
            self.reset()

    # reset and direct access
    def reset(self):
        self.value = 0
        self.known = self.all_cells

    def set_cells(self, value, known=None):
        self.value = value & self.all_cells
        self.known = self.all_cells if known is None else known & self.all_cells
        self.value &= self.known

    def cell(self, chain, cell):
        flop = self.layout.flop(chain, cell)
        if not (self.known >> flop) & 1:
            return None
        return (self.value >> flop) & 1

    def field(self, lsb, width):
        mask = (1 << width) - 1
        if (self.known >> lsb) & mask != mask:
            return None
        return (self.value >> lsb) & mask

    # scan path
    def scan_out(self):
        return ((self.value >> self.tail_shift) & self.row_mask,
                (self.known >> self.tail_shift) & self.row_mask)

    def shift(self, scan_in):
        """One scan clock. Returns the scan_out pair seen before the edge."""
        if isinstance(scan_in, tuple):
            in_value, in_known = scan_in
        else:
            in_value, in_known = scan_in, self.row_mask
        out = self.scan_out()
        self.value = ((self.value << self.core.num_chains)
                      | (in_value & in_known & self.row_mask)) & self.all_cells
        self.known = ((self.known << self.core.num_chains)
                      | (in_known & self.row_mask)) & self.all_cells
        return out

    # functional path
    def func_out(self):
        layout = self.layout
        acc_width = 2 * layout.width
        acc_mask = (1 << acc_width) - 1
        out_mask = (1 << self.core.num_func_out) - 1
        value = (self.value >> layout.acc_lsb) & acc_mask
        # bits above acc are tied to zero, so they are known
        known = ((self.known >> layout.acc_lsb) & acc_mask) | (out_mask & ~acc_mask)
        return value & out_mask, known & out_mask

    def clock(self, func_in):
        """One functional clock (scan_en low) with a known func_in word."""
        core = self.core
        layout = self.layout
        width = layout.width
        word_mask = (1 << width) - 1
        product_mask = (1 << (2 * width)) - 1

        operands = func_in & ((1 << core.num_func_in) - 1)
        a_next = operands & word_mask
        b_next = (operands >> width) & word_mask

        a = self.field(layout.a_lsb, width)
        b = self.field(layout.b_lsb, width)
        p = self.field(layout.p_lsb, 2 * width)
        acc = self.field(layout.acc_lsb, 2 * width)

        if a is None or b is None:
            p_next, p_known = 0, 0
        else:
            p_next, p_known = (a * b) & product_mask, product_mask
        if acc is None or p is None:
            acc_next, acc_known = 0, 0
        else:
            acc_next, acc_known = (acc + p) & product_mask, product_mask

        if core.x_values is None:
            x_value, x_known = 0, 0
        else:
            x_value = (core.x_values[0] & 1) | ((core.x_values[1] & 1) << 1)
            x_known = 3

        used_mask = (1 << layout.num_used) - 1
        value = (self.value & ~used_mask
                 | a_next << layout.a_lsb
                 | b_next << layout.b_lsb
                 | p_next << layout.p_lsb
                 | acc_next << layout.acc_lsb
                 | x_value << layout.x0_index)
        known = (self.known & ~used_mask
                 | word_mask << layout.a_lsb
                 | word_mask << layout.b_lsb
                 | p_known << layout.p_lsb
                 | acc_known << layout.acc_lsb
                 | x_known << layout.x0_index)

        # stuck-at on the functional D input of one cell
        if core.fault is not None:
            chain, cell, stuck = core.fault
            if 0 <= chain < core.num_chains and 0 <= cell < core.chain_length:
                bit = 1 << layout.flop(chain, cell)
                value = value & ~bit | (bit if stuck & 1 else 0)
                known |= bit

        self.value = value & self.all_cells
        self.known = known & self.all_cells
