# =============================================================================
# test_model.py : model checks against galois and the tap generator
# =============================================================================

import importlib.util
import random
import sys
from pathlib import Path

import galois
import pytest

MODEL_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(MODEL_DIR))

import mlb_model as mm  # noqa: E402
from mlb_model import (CoreConfig, RunConfig, SignatureRing, compact,  # noqa: E402
                       compare_ring, core_chain_map, misr_step, prpg_outputs,
                       prpg_step, ring_after_run, run_bits, simulate_run,
                       x_chains)

GF2 = galois.GF(2)
PRPG_POLY = galois.Poly.Int((1 << 32) | 0x00400007, field=GF2)
MISR_POLY = galois.Poly.Int((1 << 32) | 0x000000C5, field=GF2)
X = galois.Poly.Int(2, field=GF2)
REPO = MODEL_DIR.parent.parent


def poly(word):
    return galois.Poly.Int(word, field=GF2)


def x_mask(core):
    return sum(1 << chain for chain in x_chains(core))


# =============================================================================
# Polynomials
# =============================================================================

def test_polynomials_primitive():
    assert PRPG_POLY.is_primitive()
    assert MISR_POLY.is_primitive()
    assert str(PRPG_POLY) == "x^32 + x^22 + x^2 + x + 1"
    assert str(MISR_POLY) == "x^32 + x^7 + x^6 + x^2 + 1"


def test_model_constants_match_polynomials():
    assert mm.PRPG_POLY == int(PRPG_POLY) & mm.WORD_MASK
    assert mm.MISR_POLY == int(MISR_POLY) & mm.WORD_MASK


# =============================================================================
# PRPG
# =============================================================================

@pytest.mark.parametrize("trial", range(20))
def test_prpg_advance_is_multiplication_by_x(trial):
    rng = random.Random(1000 + trial)
    seed = rng.randrange(1, 1 << 32)
    count = rng.randrange(0, 3000)
    state = seed
    for _ in range(count):
        state = prpg_step(state)
    assert poly(state) == (poly(seed) * pow(X, count, PRPG_POLY)) % PRPG_POLY


def test_prpg_single_steps_against_formula():
    rng = random.Random(7)
    for _ in range(500):
        state = rng.randrange(0, 1 << 32)
        expected = (state << 1) & mm.WORD_MASK
        if state >> 31:
            expected ^= 0x00400007
        assert prpg_step(state) == expected


def test_prpg_does_not_return_early():
    # the orbit of a primitive polynomial has no short cycle
    state = 1
    for step in range(1, 1 << 12):
        state = prpg_step(state)
        assert state != 1, step


# =============================================================================
# Tap table, phase shifter, weights and input bits
# =============================================================================

def load_generator():
    spec = importlib.util.spec_from_file_location("gen_taps", REPO / "scripts" / "gen_taps.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def test_parsed_table_matches_generator():
    chain_taps, weight_taps, input_taps = load_generator().draw_tables()
    assert mm.CHAIN_TAP == [tuple(t) for t in chain_taps]
    assert mm.WEIGHT_TAP == [tuple(t) for t in weight_taps]
    assert mm.INPUT_TAP == [tuple(t) for t in input_taps]


@pytest.mark.parametrize("num_chains", [8, 32, 64])
def test_phase_shifter_is_xor_of_taps(num_chains):
    rng = random.Random(num_chains)
    for _ in range(200):
        state = rng.randrange(0, 1 << 32)
        word = prpg_outputs(state, num_chains, 0)
        assert word >> num_chains == 0
        for chain in range(num_chains):
            a, b, d = mm.CHAIN_TAP[chain]
            expected = ((state >> a) ^ (state >> b) ^ (state >> d)) & 1
            assert (word >> chain) & 1 == expected


def test_weight_codes():
    rng = random.Random(11)
    num_chains = 64
    for _ in range(200):
        state = rng.randrange(0, 1 << 32)
        weight = rng.randrange(0, 1 << 16)
        plain = prpg_outputs(state, num_chains, 0)
        weighted = prpg_outputs(state, num_chains, weight)
        assert prpg_outputs(state, num_chains, weight, edt=True) == plain
        for chain in range(num_chains):
            code = (weight >> (2 * (chain % 8))) & 3
            e, f = mm.WEIGHT_TAP[chain]
            ps = (plain >> chain) & 1
            tap_e = (state >> e) & 1
            tap_f = (state >> f) & 1
            expected = [ps, ps & tap_e, ps | tap_e, ps & tap_e & tap_f][code]
            assert (weighted >> chain) & 1 == expected


@pytest.mark.parametrize("code, probability", [(0, 0.5), (1, 0.25), (2, 0.75), (3, 0.125)])
def test_weight_probabilities(code, probability):
    weight = sum(code << (2 * group) for group in range(8))
    state = 0x1234_5678
    ones = 0
    samples = 4000
    for _ in range(samples):
        ones += prpg_outputs(state, 64, weight).bit_count()
        state = prpg_step(state)
    assert abs(ones / (64 * samples) - probability) < 0.02


def test_run_bits_are_xor_of_input_taps():
    rng = random.Random(3)
    for _ in range(100):
        state = rng.randrange(0, 1 << 32)
        word = run_bits(state, 256)
        for cell in range(256):
            g, h = mm.INPUT_TAP[cell]
            assert (word >> cell) & 1 == ((state >> g) ^ (state >> h)) & 1
        assert run_bits(state, 17) == word & ((1 << 17) - 1)


# =============================================================================
# Compactor and MISR
# =============================================================================

def test_compactor_folds_chains():
    rng = random.Random(5)
    for num_chains in (8, 32, 40, 64):
        for _ in range(100):
            scan_out = rng.randrange(0, 1 << num_chains)
            mask = rng.randrange(0, 1 << num_chains)
            expected = 0
            for chain in range(num_chains):
                if (scan_out >> chain) & 1 and not (mask >> chain) & 1:
                    expected ^= 1 << (chain % 32)
            assert compact(scan_out, mask, num_chains) == expected


@pytest.mark.parametrize("trial", range(10))
def test_misr_signature_is_polynomial_remainder(trial):
    rng = random.Random(2000 + trial)
    count = rng.randrange(1, 400)
    samples = [rng.randrange(0, 1 << 32) for _ in range(count)]
    misr = 0
    for lines in samples:
        misr = misr_step(misr, lines)
    total = poly(0)
    for t, lines in enumerate(samples):
        total += poly(lines) * X ** (count - 1 - t)
    assert poly(misr) == total % MISR_POLY


def test_unknown_line_spreads_through_misr():
    misr = (0, mm.WORD_MASK)
    misr = misr_step(misr, (0, mm.WORD_MASK & ~(1 << 3)))
    assert misr[1] == mm.WORD_MASK & ~(1 << 3)
    for _ in range(40):
        misr = misr_step(misr, 0)
    assert misr[1] != mm.WORD_MASK


def test_masked_unknown_does_not_reach_lines():
    lines = compact((0b1010, 0b11110111), 0b1000, 8)
    assert lines == (0b0010, mm.WORD_MASK)
    lines = compact((0b1010, 0b11110111), 0b0000, 8)
    assert lines[1] == mm.WORD_MASK & ~0b1000


# =============================================================================
# Signature ring
# =============================================================================

def test_ring_push_and_read():
    ring = SignatureRing()
    for word in range(100, 116):
        ring.push(word)
    assert ring.entries() == list(range(100, 116))
    reads = [ring.pop() for _ in range(16)]
    assert reads == list(range(100, 116))
    assert ring.entries() == list(range(100, 116))
    ring.push(7)
    assert ring.entries() == list(range(101, 116)) + [7]


@pytest.mark.parametrize("window_count", [1, 4, 16])
def test_ring_after_run_order(window_count):
    ring = SignatureRing([1000 + i for i in range(16)])
    expected = [2000 + k for k in range(window_count)]
    for word in expected:
        ring.push(word)
    actual = list(expected)
    actual[window_count - 1] ^= 1
    after = ring_after_run(ring, window_count, actual)
    entries = after.entries()
    assert entries[:window_count] == actual
    assert entries[window_count:] == ring.entries()[:16 - window_count]
    fail_map, first_fail = compare_ring(ring, window_count, actual)
    assert fail_map == 1 << (window_count - 1)
    assert first_fail == window_count - 1
    assert compare_ring(ring, window_count, expected) == (0, 0)


def test_ring_undefined_and_unknown_entries_mismatch():
    ring = SignatureRing()
    assert compare_ring(ring, 2, [5, 6]) == (0b11, 0)
    ring.push(5)
    ring.push(6)
    assert compare_ring(ring, 2, [5, None]) == (0b10, 1)
    assert ring_after_run(ring, 2, [5, None]).entries()[:2] == [5, None]


def test_stale_entries_after_longer_run():
    ring = SignatureRing()
    for word in range(16):
        ring.push(word)
    ring = ring_after_run(ring, 16, [500 + k for k in range(16)])
    for word in (900, 901, 902, 903):
        ring.push(word)
    assert compare_ring(ring, 4, [900, 901, 902, 903]) == (0, 0)


# =============================================================================
# Core layout
# =============================================================================

def test_chain_map_positions():
    core = CoreConfig(num_chains=8, chain_length=16)
    layout = core_chain_map(core)
    assert layout["a[0]"] == (0, 0)
    assert layout["b[0]"] == (16 % 8, 16 // 8)
    assert layout["acc[31]"] == ((64 + 31) % 8, (64 + 31) // 8)
    assert layout["x0"] == (96 % 8, 12)
    assert layout["x1"] == (97 % 8, 12)
    assert x_chains(core) == {0, 1}
    assert len(layout) == 128
    assert len(set(layout.values())) == 128


def test_core_too_small_is_refused():
    with pytest.raises(ValueError):
        core_chain_map(CoreConfig(num_chains=8, chain_length=12))


# =============================================================================
# Run
# =============================================================================

def test_load_stream_and_input_bits():
    core = CoreConfig(num_chains=8, chain_length=16, x_values=(0, 1))
    run = RunConfig(chain_length=16, window_count=2, window_patterns=3, seeds=[0xACE1],
                    weight=0x1B1B, num_chains=8)
    result = simulate_run(run, core)
    assert len(result.loads) == 7
    assert len(result.input_bits) == 6
    state = 0xACE1
    for load, words in enumerate(result.loads):
        assert len(words) == 16
        for word in words:
            assert word == prpg_outputs(state, 8, 0x1B1B)
            state = prpg_step(state)
        if load < 6:
            assert result.input_bits[load] == run_bits(state, 32)


def test_reload_reseeds_first_load_of_window():
    core = CoreConfig(num_chains=8, chain_length=16, x_values=(0, 0))
    seeds = [0x1111, 0x2222, 0x3333]
    run = RunConfig(chain_length=16, window_count=3, window_patterns=2, reload=True,
                    seeds=seeds, num_chains=8)
    result = simulate_run(run, core)
    for window, seed in enumerate(seeds):
        assert result.loads[2 * window][0] == prpg_outputs(seed, 8, 0)
    assert result.loads[6][0] == prpg_outputs(result_state(seeds[2], 2 * 16), 8, 0)

    # a missing entry reloads the last written seed
    short = simulate_run(RunConfig(chain_length=16, window_count=3, window_patterns=2,
                                   reload=True, seeds=seeds[:2], num_chains=8), core)
    assert short.loads[4] == short.loads[2]


def result_state(seed, count):
    for _ in range(count):
        seed = prpg_step(seed)
    return seed


def test_reload_mask_applies_after_first_load():
    core = CoreConfig(num_chains=8, chain_length=16)
    mask = x_mask(core)
    # window 0 masks the X chains, the X reaches the MISR only through the
    # loads that follow the mask drop at the end of window 1's first load
    run = RunConfig(chain_length=16, window_count=2, window_patterns=2, reload=True,
                    seeds=[5, 9], masks=[mask, 0], num_chains=8)
    result = simulate_run(run, core)
    assert result.signatures[0] is not None
    assert result.signatures[1] is None
    assert result.fail_map & 0b10


def test_zero_seed_errors():
    core = CoreConfig(num_chains=8, chain_length=16, x_values=(0, 0))
    assert simulate_run(RunConfig(chain_length=16, seeds=[0], num_chains=8), core).code == 4
    result = simulate_run(RunConfig(chain_length=16, window_count=3, window_patterns=1,
                                    reload=True, seeds=[7, 0], num_chains=8), core)
    assert result.code == mm.CODE_ERR_ZERO_SEED
    assert not result.passed
    assert len(result.loads) == 1


@pytest.mark.parametrize("field_name, value, code", [
    ("chain_length", 0, 5), ("chain_length", 1025, 5), ("window_count", 0, 6),
    ("window_count", 17, 6), ("window_patterns", 0, 7), ("settle", 0, 8),
    ("settle", 7, 8)])
def test_configuration_errors(field_name, value, code):
    run = RunConfig(chain_length=16, seeds=[1], num_chains=8)
    setattr(run, field_name, value)
    assert simulate_run(run, CoreConfig(num_chains=8, chain_length=16)).code == code


# =============================================================================
# Independent recomputation of a run
# =============================================================================

def reference_signatures(run, core):
    """Recomputes the window signatures from the load stream with galois."""
    width = core.width
    num_chains = core.num_chains
    length = core.chain_length
    word_mask = (1 << width) - 1
    product_mask = (1 << 2 * width) - 1
    mask = run.masks[0] if run.masks else 0
    result = simulate_run(run, core)
    num_patterns = run.window_count * run.window_patterns

    def cell_bits(words):
        # cell j of chain c holds bit c of the word sent by shift L - j
        flops = []
        for flop in range(num_chains * length):
            chain, cell = flop % num_chains, flop // num_chains
            flops.append((words[length - 1 - cell] >> chain) & 1)
        return flops

    def to_int(bits):
        return sum(bit << i for i, bit in enumerate(bits))

    streams = [[] for _ in range(run.window_count)]
    for pattern in range(num_patterns):
        flops = cell_bits(result.loads[pattern])
        a = to_int(flops[0:width])
        b = to_int(flops[width:2 * width])
        p = to_int(flops[2 * width:4 * width])
        acc = to_int(flops[4 * width:6 * width])
        operands = result.input_bits[pattern] & ((1 << core.num_func_in) - 1)
        in_a, in_b = operands & word_mask, (operands >> width) & word_mask
        launch_p, launch_acc = (a * b) & product_mask, (acc + p) & product_mask
        final_p = (in_a * in_b) & product_mask
        final_acc = (launch_acc + launch_p) & product_mask
        new = ([(in_a >> i) & 1 for i in range(width)]
               + [(in_b >> i) & 1 for i in range(width)]
               + [(final_p >> i) & 1 for i in range(2 * width)]
               + [(final_acc >> i) & 1 for i in range(2 * width)]
               + list(core.x_values))
        flops[:len(new)] = new
        for shift in range(length):
            lines = 0
            for chain in range(num_chains):
                if not (mask >> chain) & 1:
                    lines ^= flops[(length - 1 - shift) * num_chains + chain] << (chain % 32)
            streams[pattern // run.window_patterns].append(lines)

    signatures = []
    for stream in streams:
        total = poly(0)
        for t, lines in enumerate(stream):
            total += poly(lines) * X ** (len(stream) - 1 - t)
        signatures.append(int(total % MISR_POLY))
    return result, signatures


@pytest.mark.parametrize("num_chains, length, windows, patterns, weight", [
    (8, 16, 2, 3, 0), (32, 4, 3, 2, 0x5A5A), (16, 8, 1, 5, 0xFFFF)])
def test_run_against_independent_recomputation(num_chains, length, windows, patterns, weight):
    core = CoreConfig(num_chains=num_chains, chain_length=length, x_values=(1, 0))
    run = RunConfig(chain_length=length, window_count=windows, window_patterns=patterns,
                    seeds=[0xC0FFEE], weight=weight, masks=[0b100], num_chains=num_chains)
    result, signatures = reference_signatures(run, core)
    assert result.signatures == signatures
    assert result.misr_final == 0

    run.expected = signatures
    good = simulate_run(run, core)
    assert good.passed and good.fail_map == 0 and good.code == mm.CODE_PASS


def test_expected_build_single_signature():
    core = CoreConfig(num_chains=8, chain_length=16, x_values=(0, 0))
    run = RunConfig(chain_length=16, window_count=2, window_patterns=2, seeds=[77],
                    window_sig_en=False, num_chains=8)
    result = simulate_run(run, core)
    assert len(result.signatures) == 1
    assert result.misr_final == result.signatures[0]
    assert result.fail_map == 1 and not result.passed

    # the uncleared MISR equals the polynomial remainder over both windows
    ring_run = RunConfig(chain_length=16, window_count=1, window_patterns=4, seeds=[77],
                         num_chains=8)
    assert simulate_run(ring_run, core).signatures == result.signatures

    run.expected = result.signatures[0]
    assert simulate_run(run, core).passed


# =============================================================================
# Faults and X sources
# =============================================================================

def test_fault_on_accumulator_is_detected():
    core = CoreConfig(num_chains=8, chain_length=16, x_values=(0, 0))
    run = RunConfig(chain_length=16, window_count=4, window_patterns=4, seeds=[0x55AA],
                    num_chains=8)
    golden = simulate_run(run, core)
    run.expected = golden.signatures
    assert simulate_run(run, core).passed
    chain, cell = core_chain_map(core)["acc[3]"]
    faulty = CoreConfig(num_chains=8, chain_length=16, x_values=(0, 0), fault=(chain, cell, 1))
    result = simulate_run(run, faulty)
    assert not result.passed
    assert result.first_fail == (result.fail_map & -result.fail_map).bit_length() - 1


def test_unmasked_x_gives_unknown_signature():
    core = CoreConfig(num_chains=8, chain_length=16)
    run = RunConfig(chain_length=16, window_count=2, window_patterns=2, seeds=[3],
                    num_chains=8)
    result = simulate_run(run, core)
    assert result.signatures == [None, None]
    assert result.fail_map == 0b11 and not result.passed

    run.expected = [0, 0]
    assert simulate_run(run, core).fail_map == 0b11


def test_masked_x_gives_known_signature():
    core = CoreConfig(num_chains=8, chain_length=16)
    run = RunConfig(chain_length=16, window_count=2, window_patterns=2, seeds=[3],
                    masks=[x_mask(core)], num_chains=8)
    unknown = simulate_run(run, core)
    assert None not in unknown.signatures
    for values in ((0, 0), (1, 1), (0, 1)):
        known = simulate_run(run, CoreConfig(num_chains=8, chain_length=16, x_values=values))
        assert known.signatures == unknown.signatures

    run.expected = unknown.signatures
    assert simulate_run(run, core).passed


def test_x_values_are_observed_when_unmasked():
    run = RunConfig(chain_length=16, seeds=[3], num_chains=8)
    zero = simulate_run(run, CoreConfig(num_chains=8, chain_length=16, x_values=(0, 0)))
    one = simulate_run(run, CoreConfig(num_chains=8, chain_length=16, x_values=(1, 0)))
    assert None not in zero.signatures + one.signatures
    assert zero.signatures != one.signatures
