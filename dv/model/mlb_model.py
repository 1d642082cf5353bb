# =============================================================================
# mlb_model.py : bit-exact transaction model of the LBIST run
# =============================================================================

import re
from dataclasses import dataclass, field
from pathlib import Path

try:
    from .mlb_core_model import (CoreConfig, CoreLayout, CoreModel,
                                 core_chain_map, x_chains)
except ImportError:
    from mlb_core_model import (CoreConfig, CoreLayout, CoreModel,
                                core_chain_map, x_chains)

__all__ = [
    "CoreConfig", "CoreLayout", "CoreModel", "EdtRunResult", "RunConfig",
    "RunResult", "SignatureRing", "compact", "compare_ring", "core_chain_map",
    "edt_fold", "edt_step", "loaded_cell", "misr_step", "prpg_outputs",
    "prpg_step", "random_cubes", "ring_after_run", "run_bits",
    "simulate_edt_run", "simulate_run", "solve_channels", "x_chains",
]


# =============================================================================
# Constants
# =============================================================================

WORD_BITS          = 32
WORD_MASK          = (1 << WORD_BITS) - 1
PRPG_POLY          = 0x00400007
MISR_POLY          = 0x000000C5
EDT_INJECT_STAGES  = (0, 8, 16, 24)
NUM_LINES          = 32
NUM_GROUPS         = 8
RING_DEPTH         = 16
MAX_CHAIN_LENGTH   = 1024
MAX_WINDOWS        = 16
MAX_PATTERNS       = (1 << 16) - 1
SETTLE_MIN         = 1
SETTLE_MAX         = 6

CODE_NONE                = 0
CODE_PASS                = 1
CODE_FAIL                = 2
CODE_ABORTED             = 3
CODE_ERR_ZERO_SEED       = 4
CODE_ERR_CHAIN_LENGTH    = 5
CODE_ERR_WINDOW_COUNT    = 6
CODE_ERR_WINDOW_PATTERNS = 7
CODE_ERR_SETTLE          = 8
CODE_ERR_MODE            = 9


# =============================================================================
# Tap table
# =============================================================================

TAPS_PATH = Path(__file__).resolve().parent.parent.parent / "rtl" / "mlb_taps_pkg.sv"


def load_taps(path=TAPS_PATH):
    text = Path(path).read_text()
    tables = {}
    pattern = re.compile(
        r"localparam\s+int\s+unsigned\s+(\w+)\s*\[\w+\]\[(\d+)\]\s*=\s*'\{(.*?)\};",
        re.S)
    for match in pattern.finditer(text):
        name, width, body = match.group(1), int(match.group(2)), match.group(3)
        body = re.sub(r"//[^\n]*", "", body)
        rows = [tuple(int(v) for v in row.split(","))
                for row in re.findall(r"'\{([^{}]*)\}", body)]
        if any(len(row) != width for row in rows):
            raise ValueError(f"{path}: ragged row in {name}")
        tables[name] = rows
    for name in ("CHAIN_TAP", "WEIGHT_TAP", "INPUT_TAP"):
        if name not in tables:
            raise ValueError(f"{path}: {name} not found")
    return tables


_TABLES = load_taps()
CHAIN_TAP = _TABLES["CHAIN_TAP"]
WEIGHT_TAP = _TABLES["WEIGHT_TAP"]
INPUT_TAP = _TABLES["INPUT_TAP"]

_CHAIN_MASK = [sum(1 << s for s in taps) for taps in CHAIN_TAP]
_INPUT_MASK = [sum(1 << s for s in taps) for taps in INPUT_TAP]


# =============================================================================
# Unknown-aware values
# =============================================================================
# A pair (value, known) carries unknown bits. Unknown bits hold value zero.

def _as_pair(word, width=WORD_BITS):
    if isinstance(word, tuple):
        value, known = word
        return value & known, known
    return word, (1 << width) - 1


def _known_or_none(pair, width=WORD_BITS):
    value, known = pair
    if known & ((1 << width) - 1) != (1 << width) - 1:
        return None
    return value


# =============================================================================
# PRPG, phase shifter and input bits
# =============================================================================

def prpg_step(s):
    return ((s << 1) ^ (PRPG_POLY if (s >> 31) & 1 else 0)) & WORD_MASK


def prpg_advance(s, count):
    for _ in range(count):
        s = prpg_step(s)
    return s


def edt_step(s, channels):
    """PRPG advance with channel k XORed into stage 8k of the advanced state."""
    s = prpg_step(s)
    for channel, stage in enumerate(EDT_INJECT_STAGES):
        s ^= ((channels >> channel) & 1) << stage
    return s


def phase_shift(s, chain):
    return (s & _CHAIN_MASK[chain]).bit_count() & 1


def prpg_outputs(s, num_chains, weight, edt=False):
    word = 0
    for chain in range(num_chains):
        bit = phase_shift(s, chain)
        code = 0 if edt else (weight >> (2 * (chain % NUM_GROUPS))) & 3
        if code:
            first, second = WEIGHT_TAP[chain]
            tap_e = (s >> first) & 1
            tap_f = (s >> second) & 1
            if code == 1:
                bit &= tap_e
            elif code == 2:
                bit |= tap_e
            else:
                bit &= tap_e & tap_f
        word |= bit << chain
    return word


def run_bits(s, num_func_in):
    word = 0
    for cell in range(num_func_in):
        word |= ((s & _INPUT_MASK[cell]).bit_count() & 1) << cell
    return word


# =============================================================================
# Compactor and MISR
# =============================================================================

def _compact_pair(scan_out, mask, num_chains):
    value, known = scan_out
    chain_mask = (1 << num_chains) - 1
    active = ~mask & chain_mask
    value &= active
    unknown = ~known & active
    lines = 0
    lines_unknown = 0
    while value or unknown:
        lines ^= value & WORD_MASK
        lines_unknown |= unknown & WORD_MASK
        value >>= NUM_LINES
        unknown >>= NUM_LINES
    lines_known = ~lines_unknown & WORD_MASK
    return lines & lines_known, lines_known


def compact(scan_out_word, mask, num_chains):
    pair = _compact_pair(_as_pair(scan_out_word, num_chains), mask, num_chains)
    return pair if isinstance(scan_out_word, tuple) else pair[0]


def _misr_pair(misr, lines):
    value, known = misr
    line_value, line_known = lines
    unknown = ~known & WORD_MASK
    next_unknown = ((unknown << 1) & WORD_MASK) | (~line_known & WORD_MASK)
    if (unknown >> 31) & 1:
        next_unknown |= MISR_POLY
    next_value = ((value << 1) ^ (MISR_POLY if (value >> 31) & 1 else 0)
                  ^ line_value) & WORD_MASK
    next_known = ~next_unknown & WORD_MASK
    return next_value & next_known, next_known


def misr_step(m, lines):
    pair = _misr_pair(_as_pair(m), _as_pair(lines))
    if isinstance(m, tuple) or isinstance(lines, tuple):
        return pair
    return pair[0]


# =============================================================================
# Signature ring
# =============================================================================

class SignatureRing:
    def __init__(self, entries=None):
        self._entries = list(entries) if entries is not None else [None] * RING_DEPTH
        if len(self._entries) != RING_DEPTH:
            raise ValueError("the ring holds 16 entries")

    def push(self, word) -> None:
        self._entries.pop(0)
        self._entries.append(None if word is None else word & WORD_MASK)

    def pop(self):
        head = self._entries.pop(0)
        self._entries.append(head)
        return head

    def rotate(self, n) -> None:
        for _ in range(n):
            self.pop()

    def entries(self) -> list:
        return list(self._entries)

    def copy(self):
        return SignatureRing(self._entries)


def _ring_pass(ring, window_count, signatures):
    work = ring.copy()
    fail_map = 0
    work.rotate(RING_DEPTH - window_count)
    for window in range(window_count):
        expected = work.entries()[0]
        actual = signatures[window] if window < len(signatures) else None
        if expected is None or actual is None or expected != actual:
            fail_map |= 1 << window
        work.push(actual)
    work.rotate(RING_DEPTH - window_count)
    return work, fail_map


def _first_fail(fail_map):
    if fail_map == 0:
        return 0
    return (fail_map & -fail_map).bit_length() - 1


def ring_after_run(ring: SignatureRing, window_count: int, signatures: list) -> SignatureRing:
    return _ring_pass(ring, window_count, signatures)[0]


def compare_ring(ring: SignatureRing, window_count: int, signatures: list) -> tuple:
    fail_map = _ring_pass(ring, window_count, signatures)[1]
    return fail_map, _first_fail(fail_map)


# =============================================================================
# Run
# =============================================================================

@dataclass
class RunConfig:
    chain_length: int
    window_count: int = 1
    window_patterns: int = 1
    settle: int = 2
    weight: int = 0
    reload: bool = False
    seeds: list = field(default_factory=list)
    masks: list = field(default_factory=list)
    window_sig_en: bool = True
    expected: list | int | None = None
    num_chains: int = 32
    num_func_in: int = 32
    max_chain_length: int = MAX_CHAIN_LENGTH


@dataclass
class RunResult:
    signatures: list
    fail_map: int
    first_fail: int
    passed: bool
    loads: list
    input_bits: list
    misr_final: int | None
    code: int = CODE_NONE


def _check_start(run):
    seed = run.seeds[0] if run.seeds else 0
    if seed & WORD_MASK == 0:
        return CODE_ERR_ZERO_SEED
    if not 1 <= run.chain_length <= run.max_chain_length:
        return CODE_ERR_CHAIN_LENGTH
    if not 1 <= run.window_count <= MAX_WINDOWS:
        return CODE_ERR_WINDOW_COUNT
    if not 1 <= run.window_patterns <= MAX_PATTERNS:
        return CODE_ERR_WINDOW_PATTERNS
    if not SETTLE_MIN <= run.settle <= SETTLE_MAX:
        return CODE_ERR_SETTLE
    return CODE_NONE


def _expected_word(run, window):
    if run.expected is None:
        return None
    if isinstance(run.expected, int):
        return run.expected if window == 0 else None
    return run.expected[window] if window < len(run.expected) else None


def simulate_run(run: RunConfig, core: CoreConfig) -> RunResult:
    if run.num_chains != core.num_chains:
        raise ValueError("controller and core chain counts differ")

    code = _check_start(run)
    if code != CODE_NONE:
        return RunResult([], 0, 0, False, [], [], None, code)

    chain_length = run.chain_length
    window_patterns = run.window_patterns
    num_patterns = run.window_count * window_patterns
    num_chains = run.num_chains
    chain_mask = (1 << num_chains) - 1

    # entry: seed, mask, cleared MISR, core state unknown
    seed_register = run.seeds[0] & WORD_MASK
    mask_register = (run.masks[0] if run.masks else 0) & chain_mask
    prpg = seed_register
    active_mask = mask_register
    misr = (0, WORD_MASK)
    model = CoreModel(core)

    signatures = []
    fail_map = 0
    loads = []
    input_bits = []

    for load in range(num_patterns + 1):
        boundary = run.reload and load % window_patterns == 0 and 0 < load < num_patterns

        # armed boundary takes the whole set, and SEED and MASK_NEXT keep their
        # last written value when no new entry is given
        if boundary:
            window = load // window_patterns
            if window < len(run.seeds):
                seed_register = run.seeds[window] & WORD_MASK
            if window < len(run.masks):
                mask_register = run.masks[window] & chain_mask
            if seed_register == 0:
                code = CODE_ERR_ZERO_SEED
                break
            prpg = seed_register

        # shifts
        words = []
        for _ in range(chain_length):
            if load > 0:
                misr = _misr_pair(misr, _compact_pair(model.scan_out(), active_mask, num_chains))
            word = prpg_outputs(prpg, num_chains, run.weight)
            words.append(word)
            model.shift(word)
            prpg = prpg_step(prpg)
        loads.append(words)

        if boundary:
            active_mask = mask_register

        # window end
        if load > 0 and load % window_patterns == 0:
            window = load // window_patterns - 1
            signature = _known_or_none(misr)
            if run.window_sig_en:
                signatures.append(signature)
                expected = _expected_word(run, window)
                if signature is None or expected is None or signature != expected:
                    fail_map |= 1 << window
                misr = (0, WORD_MASK)
            elif load == num_patterns:
                signatures = [signature]
                expected = _expected_word(run, 0)
                if signature is None or expected is None or signature != expected:
                    fail_map |= 1

        # launch and capture with run_bits held
        if load < num_patterns:
            bits = run_bits(prpg, run.num_func_in)
            input_bits.append(bits)
            model.clock(bits)
            model.clock(bits)

    if code == CODE_NONE:
        code = CODE_FAIL if fail_map else CODE_PASS
    return RunResult(
        signatures=signatures,
        fail_map=fail_map,
        first_fail=_first_fail(fail_map),
        passed=code == CODE_PASS,
        loads=loads,
        input_bits=input_bits,
        misr_final=_known_or_none(misr),
        code=code,
    )


# =============================================================================
# Production-scan run
# =============================================================================

EDT_CHANNELS = len(EDT_INJECT_STAGES)
FOLD_BITS    = 4

_FOLD_GROUPS = [sum(1 << line for line in range(bit, NUM_LINES, FOLD_BITS))
                for bit in range(FOLD_BITS)]


def _fold_pair(lines):
    value, known = lines
    fold = 0
    fold_known = 0
    for bit, group in enumerate(_FOLD_GROUPS):
        fold |= ((value & group).bit_count() & 1) << bit
        if known & group == group:
            fold_known |= 1 << bit
    return fold & fold_known, fold_known


def edt_fold(lines):
    """WPO[3:0] for compactor lines d: bit k is the XOR of lines j = k mod 4."""
    pair = _fold_pair(_as_pair(lines))
    return pair if isinstance(lines, tuple) else pair[0]


def loaded_cell(words, chain, cell):
    """Value left in a chain cell by a load that sent the given scan-in words."""
    return (words[len(words) - 1 - cell] >> chain) & 1


@dataclass
class EdtRunResult:
    signatures: list
    fail_map: int
    first_fail: int
    passed: bool
    loads: list
    folds: list
    lines: list
    input_bits: list
    misr_final: int | None
    code: int = CODE_NONE


def _check_start_edt(run, edt_en):
    if not 1 <= run.chain_length <= run.max_chain_length:
        return CODE_ERR_CHAIN_LENGTH
    if not 1 <= run.window_count <= MAX_WINDOWS:
        return CODE_ERR_WINDOW_COUNT
    if not 1 <= run.window_patterns <= MAX_PATTERNS:
        return CODE_ERR_WINDOW_PATTERNS
    if not SETTLE_MIN <= run.settle <= SETTLE_MAX:
        return CODE_ERR_SETTLE
    if not edt_en:
        return CODE_ERR_MODE
    return CODE_NONE


def _channel_rows(channel_words, num_loads, chain_length):
    words = list(channel_words)
    if words and not isinstance(words[0], (list, tuple)):
        if len(words) > num_loads * chain_length:
            raise ValueError("more channel words than shifts in the run")
        words = [words[k:k + chain_length] for k in range(0, len(words), chain_length)]
    if len(words) > num_loads or any(len(row) > chain_length for row in words):
        raise ValueError("more channel words than shifts in the run")
    words += [[]] * (num_loads - len(words))
    return [[w & ((1 << EDT_CHANNELS) - 1) for w in row] + [0] * (chain_length - len(row))
            for row in words]


def simulate_edt_run(run: RunConfig, core: CoreConfig, channel_words, edt_en=True) -> EdtRunResult:
    """Production-scan run of the given tester channel words.

    channel_words holds one list per load (the final unload included) with
    the word sampled after each shift, or one flat list in run order. Words
    that are left out are zero. SEED, WEIGHT and the seed list of the run are
    ignored. folds and lines hold, per load and shift, the WPO[3:0] fold and
    the compactor lines as (value, known) pairs, with None in the first load.
    """
    if run.num_chains != core.num_chains:
        raise ValueError("controller and core chain counts differ")

    code = _check_start_edt(run, edt_en)
    if code != CODE_NONE:
        return EdtRunResult([], 0, 0, False, [], [], [], [], None, code)

    chain_length = run.chain_length
    window_patterns = run.window_patterns
    num_patterns = run.window_count * window_patterns
    num_chains = run.num_chains
    chain_mask = (1 << num_chains) - 1
    channels = _channel_rows(channel_words, num_patterns + 1, chain_length)

    # entry: cleared PRPG and MISR, mask, core state unknown
    mask_register = (run.masks[0] if run.masks else 0) & chain_mask
    active_mask = mask_register
    prpg = 0
    misr = (0, WORD_MASK)
    model = CoreModel(core)

    signatures = []
    fail_map = 0
    loads = []
    folds = []
    lines_seen = []
    input_bits = []

    for load in range(num_patterns + 1):
        boundary = run.reload and load % window_patterns == 0 and 0 < load < num_patterns
        if boundary:
            window = load // window_patterns
            if window < len(run.masks):
                mask_register = run.masks[window] & chain_mask

        # shifts
        words = []
        load_folds = []
        load_lines = []
        for shift in range(chain_length):
            if load > 0:
                lines = _compact_pair(model.scan_out(), active_mask, num_chains)
                misr = _misr_pair(misr, lines)
                load_lines.append(lines)
                load_folds.append(_fold_pair(lines))
            else:
                load_lines.append(None)
                load_folds.append(None)
            word = prpg_outputs(prpg, num_chains, 0, edt=True)
            words.append(word)
            model.shift(word)
            prpg = edt_step(prpg, channels[load][shift])
        loads.append(words)
        folds.append(load_folds)
        lines_seen.append(load_lines)

        if boundary:
            active_mask = mask_register

        # window end
        if load > 0 and load % window_patterns == 0:
            window = load // window_patterns - 1
            signature = _known_or_none(misr)
            if run.window_sig_en:
                signatures.append(signature)
                expected = _expected_word(run, window)
                if signature is None or expected is None or signature != expected:
                    fail_map |= 1 << window
                misr = (0, WORD_MASK)
            elif load == num_patterns:
                signatures = [signature]
                expected = _expected_word(run, 0)
                if signature is None or expected is None or signature != expected:
                    fail_map |= 1

        # launch and capture with run_bits held
        if load < num_patterns:
            bits = run_bits(prpg, run.num_func_in)
            input_bits.append(bits)
            model.clock(bits)
            model.clock(bits)

    code = CODE_FAIL if fail_map else CODE_PASS
    return EdtRunResult(
        signatures=signatures,
        fail_map=fail_map,
        first_fail=_first_fail(fail_map),
        passed=code == CODE_PASS,
        loads=loads,
        folds=folds,
        lines=lines_seen,
        input_bits=input_bits,
        misr_final=_known_or_none(misr),
        code=code,
    )


# =============================================================================
# Channel solver
# =============================================================================

def _symbolic_states(num_advances):
    """PRPG state bits after each advance from zero, as masks of channel bits.

    Bit 4t + k of a mask stands for channel k of advance t, counted from the
    first shift of the run.
    """
    state = [0] * WORD_BITS
    states = [state]
    for advance in range(num_advances):
        feedback = state[WORD_BITS - 1]
        state = [0] + state[:WORD_BITS - 1]
        for bit in range(WORD_BITS):
            if (PRPG_POLY >> bit) & 1:
                state[bit] ^= feedback
        for channel, stage in enumerate(EDT_INJECT_STAGES):
            state[stage] ^= 1 << (EDT_CHANNELS * advance + channel)
        states.append(state)
    return states


def _solve_gf2(rows, values, num_vars, rng):
    import galois
    import numpy as np

    field_gf2 = galois.GF(2)
    solution = np.zeros(num_vars, dtype=np.uint8)
    free_fill = (lambda: rng.getrandbits(1)) if rng is not None else (lambda: 0)
    if not rows:
        return [free_fill() for _ in range(num_vars)]

    num_bytes = (num_vars + 8) // 8
    matrix = np.zeros((len(rows), num_vars + 1), dtype=np.uint8)
    for index, (row, value) in enumerate(zip(rows, values)):
        bits = np.unpackbits(np.frombuffer(row.to_bytes(num_bytes, "little"), dtype=np.uint8),
                             bitorder="little")
        matrix[index, :num_vars] = bits[:num_vars]
        matrix[index, num_vars] = value & 1
    reduced = np.asarray(field_gf2(matrix).row_reduce(), dtype=np.uint8)

    pivots = []
    for row in reduced:
        nonzero = np.flatnonzero(row)
        if nonzero.size == 0:
            break
        if nonzero[0] == num_vars:
            return None
        pivots.append(int(nonzero[0]))

    pivot_set = set(pivots)
    free = [column for column in range(num_vars) if column not in pivot_set]
    for column in free:
        solution[column] = free_fill()
    if pivots:
        coefficients = field_gf2(reduced[:len(pivots), free]) if free else None
        right = field_gf2(reduced[:len(pivots), num_vars])
        if coefficients is not None:
            right = right + coefficients @ field_gf2(solution[free])
        solution[pivots] = np.asarray(right, dtype=np.uint8)
    return [int(bit) for bit in solution]


def solve_channels(cubes, num_chains, chain_length, rng=None):
    """Channel words that load every care bit of the test cubes.

    cubes holds one dict per pattern, mapping (chain, cell) to the value that
    the cell must hold after that pattern's load. The PRPG state carries
    across loads, so the whole run is solved as one system. Returns one list
    of words per load, the final unload included, or None when the cubes
    cannot be encoded. Free channel bits are drawn from rng, or zero.
    """
    num_patterns = len(cubes)
    num_advances = num_patterns * chain_length
    states = _symbolic_states(num_advances)

    rows = []
    values = []
    for pattern, cube in enumerate(cubes):
        for (chain, cell), value in sorted(cube.items()):
            if not (0 <= chain < num_chains and 0 <= cell < chain_length):
                raise ValueError(f"care bit ({chain}, {cell}) is outside the chains")
            state = states[pattern * chain_length + chain_length - 1 - cell]
            row = 0
            for tap in CHAIN_TAP[chain]:
                row ^= state[tap]
            rows.append(row)
            values.append(value & 1)

    bits = _solve_gf2(rows, values, EDT_CHANNELS * num_advances, rng)
    if bits is None:
        return None

    words = []
    for load in range(num_patterns):
        row = []
        for shift in range(chain_length):
            base = EDT_CHANNELS * (load * chain_length + shift)
            row.append(sum(bits[base + channel] << channel for channel in range(EDT_CHANNELS)))
        words.append(row)
    words.append([rng.getrandbits(EDT_CHANNELS) if rng is not None else 0 for _ in range(chain_length)])
    return words


def random_cubes(rng, num_patterns, num_chains, chain_length, density, first=0):
    """Test cubes with round(density x cells) care bits in each pattern.

    Patterns before first stay empty.
    """
    cells = [(chain, cell) for chain in range(num_chains) for cell in range(chain_length)]
    count = max(1, round(density * len(cells)))
    cubes = []
    for pattern in range(num_patterns):
        if pattern < first:
            cubes.append({})
            continue
        cubes.append({position: rng.getrandbits(1) for position in sorted(rng.sample(cells, count))})
    return cubes
