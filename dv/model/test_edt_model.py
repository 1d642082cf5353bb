# =============================================================================
# test_edt_model.py : production-scan model and channel solver checks
# =============================================================================

import random
import sys
from pathlib import Path

import galois
import pytest

MODEL_DIR = Path(__file__).resolve().parent
sys.path.insert(0, str(MODEL_DIR))

import mlb_model as mm  # noqa: E402
from mlb_model import (CoreConfig, RunConfig, compact, edt_fold,  # noqa: E402
                       edt_step, loaded_cell, phase_shift, prpg_outputs,
                       prpg_step, random_cubes, simulate_edt_run,
                       simulate_run, solve_channels, x_chains)

GF2 = galois.GF(2)
PRPG_POLY = galois.Poly.Int((1 << 32) | 0x00400007, field=GF2)
MISR_POLY = galois.Poly.Int((1 << 32) | 0x000000C5, field=GF2)
X = galois.Poly.Int(2, field=GF2)


def poly(word):
    return galois.Poly.Int(word, field=GF2)


def injection(word):
    return poly(sum(((word >> k) & 1) << (8 * k) for k in range(4)))


def x_mask(core):
    return sum(1 << chain for chain in x_chains(core))


def edt_run(num_chains, chain_length, windows=1, patterns=4, width=None, masks=None, **kwargs):
    if width is None:
        width = min(16, (num_chains * chain_length - 2) // 6)
    core = CoreConfig(num_chains=num_chains, chain_length=chain_length, width=width,
                      num_func_in=32, num_func_out=32, x_values=(1, 0))
    run = RunConfig(chain_length=chain_length, window_count=windows, window_patterns=patterns,
                    seeds=[0], masks=masks if masks is not None else [x_mask(core)],
                    num_chains=num_chains, **kwargs)
    return run, core


def random_words(rng, run):
    loads = run.window_count * run.window_patterns + 1
    return [[rng.getrandbits(4) for _ in range(run.chain_length)] for _ in range(loads)]


# =============================================================================
# Decompressor step and fold
# =============================================================================

def test_edt_step_matches_formula():
    rng = random.Random(11)
    for _ in range(2000):
        state = rng.getrandbits(32)
        word = rng.getrandbits(4)
        expected = (state << 1) ^ (0x00400007 if state >> 31 else 0)
        expected ^= (word & 1) | ((word >> 1) & 1) << 8 | ((word >> 2) & 1) << 16 | ((word >> 3) & 1) << 24
        assert edt_step(state, word) == expected & 0xFFFFFFFF


def test_edt_step_is_polynomial_multiply_and_add():
    rng = random.Random(12)
    state = 0
    reference = poly(0)
    for _ in range(3000):
        word = rng.getrandbits(4)
        state = edt_step(state, word)
        reference = (reference * X) % PRPG_POLY + injection(word)
        assert poly(state) == reference


def test_edt_step_zero_word_is_plain_advance():
    rng = random.Random(13)
    for _ in range(200):
        state = rng.getrandbits(32)
        assert edt_step(state, 0) == prpg_step(state)


def test_fold_is_xor_of_chains_mod_four():
    rng = random.Random(14)
    for num_chains in (8, 16, 32, 40, 64):
        for _ in range(200):
            scan_out = rng.getrandbits(num_chains)
            mask = rng.getrandbits(num_chains)
            fold = edt_fold(compact(scan_out, mask, num_chains))
            for bit in range(4):
                chains = [c for c in range(num_chains) if c % 4 == bit and not mask >> c & 1]
                assert (fold >> bit) & 1 == sum(scan_out >> c & 1 for c in chains) & 1


def test_fold_marks_unknown_lines():
    value, known = edt_fold((0b0010, 0xFFFFFFFF & ~(1 << 5)))
    assert known == 0b1101
    assert value == 0


# =============================================================================
# Production-scan run
# =============================================================================

@pytest.mark.parametrize("num_chains,chain_length", [(32, 4), (16, 8), (8, 1), (64, 3)])
def test_scan_in_follows_injected_state(num_chains, chain_length):
    rng = random.Random(num_chains * 100 + chain_length)
    run, core = edt_run(num_chains, chain_length, windows=2, patterns=3)
    words = random_words(rng, run)
    result = simulate_edt_run(run, core, words)
    state = poly(0)
    for load, load_words in enumerate(words):
        for shift, word in enumerate(load_words):
            expected = 0
            for chain in range(num_chains):
                expected |= phase_shift(int(state), chain) << chain
            assert result.loads[load][shift] == expected, (load, shift)
            state = (state * X) % PRPG_POLY + injection(word)


def test_flat_and_nested_words_agree():
    rng = random.Random(21)
    run, core = edt_run(32, 4, patterns=5)
    words = random_words(rng, run)
    flat = [word for row in words for word in row]
    nested = simulate_edt_run(run, core, words)
    flattened = simulate_edt_run(run, core, flat)
    assert nested.loads == flattened.loads
    assert nested.signatures == flattened.signatures


def test_zero_words_send_zero_and_seed_is_ignored():
    run, core = edt_run(32, 4, patterns=3, weight=0xFFFF)
    run.seeds = [0]
    result = simulate_edt_run(run, core, [])
    assert result.code in (mm.CODE_PASS, mm.CODE_FAIL)
    assert all(word == 0 for load in result.loads for word in load)
    run.seeds = [0x12345678]
    assert simulate_edt_run(run, core, []).loads == result.loads


def test_weighting_is_off():
    rng = random.Random(22)
    run, core = edt_run(32, 4, patterns=4)
    words = random_words(rng, run)
    plain = simulate_edt_run(run, core, words)
    run.weight = 0xB1E4
    weighted = simulate_edt_run(run, core, words)
    assert weighted.loads == plain.loads
    assert weighted.signatures == plain.signatures


def test_final_unload_words_have_no_effect():
    rng = random.Random(23)
    run, core = edt_run(16, 8, windows=2, patterns=2)
    words = random_words(rng, run)
    first = simulate_edt_run(run, core, words)
    words[-1] = [rng.getrandbits(4) for _ in words[-1]]
    second = simulate_edt_run(run, core, words)
    assert first.signatures == second.signatures
    assert first.folds == second.folds
    assert first.loads[:-1] == second.loads[:-1]


def test_first_load_has_no_response():
    rng = random.Random(24)
    run, core = edt_run(32, 4, patterns=3)
    result = simulate_edt_run(run, core, random_words(rng, run))
    assert result.folds[0] == [None] * 4
    assert all(fold is not None for load in result.folds[1:] for fold in load)


def test_signatures_are_remainders_of_lines():
    rng = random.Random(25)
    run, core = edt_run(32, 4, windows=3, patterns=2)
    result = simulate_edt_run(run, core, random_words(rng, run))
    patterns = run.window_patterns
    for window in range(run.window_count):
        samples = [pair for load in result.lines[window * patterns + 1:(window + 1) * patterns + 1]
                   for pair in load]
        assert all(known == 0xFFFFFFFF for _, known in samples)
        total = poly(0)
        for index, (value, _) in enumerate(samples):
            total += poly(value) * X ** (len(samples) - 1 - index)
        assert poly(result.signatures[window]) == total % MISR_POLY


def test_folds_follow_lines():
    rng = random.Random(26)
    run, core = edt_run(16, 8, patterns=3)
    result = simulate_edt_run(run, core, random_words(rng, run))
    for load_lines, load_folds in zip(result.lines[1:], result.folds[1:]):
        for lines, fold in zip(load_lines, load_folds):
            assert fold == edt_fold(lines)


def test_expected_signatures_pass_and_fault_fails():
    rng = random.Random(27)
    run, core = edt_run(32, 4, windows=4, patterns=3)
    words = random_words(rng, run)
    good = simulate_edt_run(run, core, words)
    run.expected = list(good.signatures)
    assert simulate_edt_run(run, core, words).passed
    detected = 0
    for chain in range(4):
        faulty = CoreConfig(**{**core.__dict__, "fault": (chain, 1, 1)})
        result = simulate_edt_run(run, faulty, words)
        if not result.passed:
            detected += 1
            assert result.code == mm.CODE_FAIL
            assert result.first_fail == (result.fail_map & -result.fail_map).bit_length() - 1
    assert detected


def test_without_ring_one_final_compare():
    rng = random.Random(28)
    run, core = edt_run(8, 16, windows=3, patterns=2, width=16, window_sig_en=False)
    words = random_words(rng, run)
    good = simulate_edt_run(run, core, words)
    assert len(good.signatures) == 1
    assert good.misr_final == good.signatures[0]
    run.expected = good.misr_final
    assert simulate_edt_run(run, core, words).passed


def test_armed_boundary_takes_mask_only():
    rng = random.Random(29)
    run, core = edt_run(32, 4, windows=2, patterns=3, reload=True)
    run.masks = [x_mask(core), (1 << 32) - 1]
    run.seeds = [0, 0]
    result = simulate_edt_run(run, core, random_words(rng, run))
    assert result.code in (mm.CODE_PASS, mm.CODE_FAIL)
    # the first load of window 1 still compacts under the old mask
    assert any(value for value, _ in result.lines[3])
    assert all(value == 0 for load in result.lines[4:] for value, _ in load)
    assert result.signatures[1] == 0


def test_configuration_codes():
    run, core = edt_run(32, 4)
    run.seeds = [0]
    assert simulate_edt_run(run, core, []).code != mm.CODE_ERR_ZERO_SEED
    assert simulate_edt_run(run, core, [], edt_en=False).code == mm.CODE_ERR_MODE
    run.settle = 0
    assert simulate_edt_run(run, core, [], edt_en=False).code == mm.CODE_ERR_SETTLE
    run.settle = 2
    run.chain_length = 0
    assert simulate_edt_run(run, core, []).code == mm.CODE_ERR_CHAIN_LENGTH


def test_lbist_model_unchanged():
    run, core = edt_run(32, 4, windows=2, patterns=2)
    run.seeds = [0x1ACE5EED]
    result = simulate_run(run, core)
    assert result.loads[0][0] == prpg_outputs(0x1ACE5EED, 32, 0)


# =============================================================================
# Channel solver
# =============================================================================

def check_cubes(cubes, result):
    for pattern, cube in enumerate(cubes):
        for (chain, cell), value in cube.items():
            assert loaded_cell(result.loads[pattern], chain, cell) == value, (pattern, chain, cell)


@pytest.mark.parametrize("num_chains,chain_length,density", [
    (32, 4, 0.05), (16, 8, 0.05), (16, 8, 0.15), (8, 16, 0.15), (64, 4, 0.03),
])
def test_solved_words_load_every_care_bit(num_chains, chain_length, density):
    rng = random.Random(int(density * 1000) + num_chains)
    run, core = edt_run(num_chains, chain_length, windows=2, patterns=4)
    solved = 0
    for _ in range(5):
        cubes = random_cubes(rng, 8, num_chains, chain_length, density, first=1)
        words = solve_channels(cubes, num_chains, chain_length, rng)
        if words is None:
            continue
        solved += 1
        assert len(words) == 9 and all(len(row) == chain_length for row in words)
        check_cubes(cubes, simulate_edt_run(run, core, words))
    assert solved >= 3


def test_cubes_from_a_run_are_always_solvable():
    rng = random.Random(31)
    run, core = edt_run(32, 4, windows=2, patterns=3)
    source = simulate_edt_run(run, core, random_words(rng, run))
    cells = [(chain, cell) for chain in range(32) for cell in range(4)]
    cubes = [{position: loaded_cell(load, *position) for position in rng.sample(cells, 20)}
             for load in source.loads[:-1]]
    words = solve_channels(cubes, 32, 4, rng)
    assert words is not None
    check_cubes(cubes, simulate_edt_run(run, core, words))


def test_first_shift_of_run_sends_zero():
    # the tail cell of pattern 0 is sent from the cleared state
    assert solve_channels([{(3, 3): 1}], 32, 4) is None
    assert solve_channels([{(3, 3): 0}], 32, 4) is not None


def test_solution_uses_earlier_loads():
    # the tail cells of pattern 1 depend on the words of load 0 only
    cubes = [{}, {(chain, 3): 1 for chain in range(4)}]
    words = solve_channels(cubes, 32, 4)
    assert words is not None
    assert any(words[0])
    run, core = edt_run(32, 4, patterns=2)
    check_cubes(cubes, simulate_edt_run(run, core, words))


def test_free_bits_follow_rng():
    cubes = random_cubes(random.Random(32), 4, 32, 4, 0.05, first=1)
    first = solve_channels(cubes, 32, 4, random.Random(1))
    second = solve_channels(cubes, 32, 4, random.Random(2))
    assert first is not None and second is not None and first != second
    run, core = edt_run(32, 4, patterns=4)
    check_cubes(cubes, simulate_edt_run(run, core, first))
    check_cubes(cubes, simulate_edt_run(run, core, second))
