# =============================================================================
# test_sn_mbist_model.py : March, fault and repair model checks
# =============================================================================

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import sn_mbist_model as mb  # noqa: E402
from sn_mbist_model import (COLUMN, ROW, Element, MemoryModel, Repair, RepairStage,  # noqa: E402
                            brute_force_repair, repair_reference, run_pass, simulate_run)

R0 = (False, False)
R1 = (False, True)
W0 = (True, False)
W1 = (True, True)
MARCH_C = mb.decode_program(mb.MARCH_C_MINUS)


def memory(faults=(), addr_width=4, data_width=8, spare_rows=2, spare_cols=2, seed=1):
    return MemoryModel(addr_width, data_width, spare_rows, spare_cols, faults, rng=random.Random(seed))


def detected(faults, elements=MARCH_C, background=mb.SOLID, **kwargs):
    return run_pass(memory(faults, **kwargs), elements, background).fails


# =============================================================================
# Program encoding
# =============================================================================

def test_march_c_minus_reset_program():
    assert MARCH_C == [
        Element(False, (W0,)),
        Element(False, (R0, W1)),
        Element(False, (R1, W0)),
        Element(True, (R0, W1)),
        Element(True, (R1, W0)),
        Element(False, (R0,)),
    ]
    assert mb.operation_count(MARCH_C, 10) == 10 * 1024
    assert mb.encode_program(MARCH_C) == mb.MARCH_C_MINUS


def test_march_c_minus_cycle_figure():
    # 10 x 1,024 + 2 x 6 elements, inside the 10 x 1,024 + 32 limit
    assert mb.pass_cycle_limit(MARCH_C, 10) == 10 * 1024 + 12
    assert mb.pass_cycle_limit(MARCH_C, 10) <= 10 * 1024 + 32


def test_program_round_trip():
    rng = random.Random(11)
    for _ in range(200):
        elements = [Element(bool(rng.randrange(2)),
                            tuple((bool(rng.randrange(2)), bool(rng.randrange(2)))
                                  for _ in range(rng.randint(1, 6))))
                    for _ in range(rng.randint(1, 8))]
        words = mb.encode_program(elements)
        assert mb.decode_program(words) == elements
        assert mb.program_startable(words)
        assert not any(mb.march_word_refused(w) for w in words)


def test_program_ends_at_first_empty_element():
    words = list(mb.MARCH_C_MINUS)
    words[1] &= 0xFFFF0FFF  # element 2 count zero
    assert len(mb.decode_program(words)) == 2
    assert not mb.program_startable((0, 0, 0, 0))
    assert not mb.program_startable((0x20000000, 0, 0, 0))


def test_count_seven_refused():
    assert mb.march_word_refused(0x00007000)
    assert mb.march_word_refused(0x70000000)
    assert not mb.march_word_refused(0x60006000)


# =============================================================================
# Backgrounds and operation order
# =============================================================================

def test_backgrounds_by_hand():
    assert mb.background_word(mb.SOLID, 5, 8) == 0x00
    assert mb.background_word(mb.CHECKERBOARD, 0, 8) == 0xAA
    assert mb.background_word(mb.CHECKERBOARD, 1, 8) == 0x55
    assert mb.background_word(mb.ROW_STRIPE, 0, 8) == 0x00
    assert mb.background_word(mb.ROW_STRIPE, 3, 8) == 0xFF
    assert mb.background_word(mb.COLUMN_STRIPE, 2, 8) == 0xAA
    assert mb.background_word(mb.COLUMN_STRIPE, 3, 12) == 0xAAA


def test_operation_order_by_hand():
    program = [Element(True, (W1, R1, W0)), Element(False, (R0,))]
    ops = [(op.addr, op.write, op.data) for op in mb.operations(program, 2, 4, mb.CHECKERBOARD)]
    assert ops == [
        (3, True, 0xA), (3, False, 0xA), (3, True, 0x5),
        (2, True, 0x5), (2, False, 0x5), (2, True, 0xA),
        (1, True, 0xA), (1, False, 0xA), (1, True, 0x5),
        (0, True, 0x5), (0, False, 0x5), (0, True, 0xA),
        (0, False, 0xA), (1, False, 0x5), (2, False, 0xA), (3, False, 0x5),
    ]


# =============================================================================
# Memory fault model
# =============================================================================

def test_clean_memory_passes_every_background():
    for background in range(4):
        assert detected([], background=background) == []


@pytest.mark.parametrize("background", range(4))
def test_march_c_minus_detects_every_fault_kind(background):
    # March C- detects every unlinked stuck-at, transition, coupling and
    # decoder fault, so every random one must show
    rng = random.Random(100 + background)
    for _ in range(60):
        a, b = rng.randrange(16), rng.randrange(8)
        other = rng.choice([x for x in range(16) if x != a])
        other_bit = rng.randrange(8)
        faults = [
            mb.stuck_at(a, b, rng.randrange(2)),
            mb.transition(a, b, rng.randrange(2)),
            mb.coupling_invert((a, b), (other, other_bit), rng.randrange(2)),
            mb.coupling_force((a, b), (other, other_bit), rng.randrange(2), rng.randrange(2)),
            mb.decoder_also(a, other, rng.randrange(2)),
            mb.decoder_instead(a, other),
        ]
        for fault in faults:
            assert detected([fault], background=background), str(fault)


def test_stuck_at_fails_exactly_the_reads_of_the_other_value():
    fails = detected([mb.stuck_at(6, 3, 1)])
    # r0 in elements 1, 3 and 5 read the stuck one
    assert [(f.addr, f.bits) for f in fails] == [(6, 0x08)] * 3
    fails = detected([mb.stuck_at(6, 3, 0)])
    assert [(f.addr, f.bits) for f in fails] == [(6, 0x08)] * 2


def test_transition_fault_by_hand():
    program = [Element(False, (W0,)), Element(False, (W1, R1))]
    fails = detected([mb.transition(2, 5, rising=1)], program)
    assert [(f.addr, f.bits) for f in fails] == [(2, 0x20)]
    # a falling transition fault stays hidden from a program that never falls
    assert detected([mb.transition(2, 5, rising=0)], program) == []


def test_coupling_invert_by_hand():
    program = [Element(False, (W0,)), Element(False, (W1,)), Element(False, (R1,))]
    fault = mb.coupling_invert((9, 0), (4, 7), rising=1)
    fails = detected([fault], program)
    # the aggressor rises before the victim is written, so the victim is rewritten
    assert fails == []
    fault = mb.coupling_invert((2, 0), (4, 7), rising=1)
    fails = detected([fault], program)
    assert [(f.addr, f.bits) for f in fails] == [(2, 0x01)]


def test_coupling_force_within_the_written_word():
    m = memory([mb.coupling_force((3, 1), (3, 6), rising=1, forced=0)])
    m.write(3, 0x00)
    m.write(3, 0xFF)
    assert m.read(3) == 0xFD


def test_decoder_faults_by_hand():
    m = memory([mb.decoder_also(1, 9, wired_or=False)])
    m.write(9, 0xF0)
    m.write(1, 0x3C)
    assert m.array[9] == 0x3C
    m.write(9, 0x0F)
    assert m.read(1) == 0x0C
    m = memory([mb.decoder_also(1, 9, wired_or=True)])
    m.write(1, 0x3C)
    m.write(9, 0x0F)
    assert m.read(1) == 0x3F
    m = memory([mb.decoder_instead(1, 9)])
    m.write(1, 0x81)
    assert m.array[9] == 0x81 and m.read(9) == 0x81


def test_spare_row_and_column_hide_array_faults():
    fault = mb.stuck_at(5, 2, 1)
    m = memory([fault])
    m.stage = RepairStage(((1, 5), (0, 0)), ((0, 0), (0, 0)))
    assert run_pass(m, MARCH_C, mb.SOLID).fails == []
    m = memory([fault])
    m.stage = RepairStage(((0, 0), (0, 0)), ((0, 0), (1, 2)))
    assert run_pass(m, MARCH_C, mb.SOLID).fails == []
    m = memory([mb.decoder_instead(5, 6)])
    m.stage = RepairStage(((1, 5), (0, 0)), ((0, 0), (0, 0)))
    assert run_pass(m, MARCH_C, mb.CHECKERBOARD).fails == []


def test_faults_in_spares_show_only_when_used():
    for fault in (mb.stuck_at(1, 4, 1, region=ROW), mb.stuck_at(7, 0, 0, region=COLUMN)):
        assert detected([fault]) == []
        m = memory([fault])
        m.stage = RepairStage(((1, 3), (1, 7)), ((1, 5), (0, 0)))
        assert run_pass(m, MARCH_C, mb.SOLID).fails


def test_lowest_spare_wins():
    m = memory([mb.stuck_at(0, 1, 1, region=ROW)])
    m.stage = RepairStage(((1, 3), (1, 3)), ((0, 0), (0, 0)))
    m.write(3, 0)
    assert m.read(3) == 0x02


@pytest.mark.parametrize("geometry", [(4, 8, 2, 2), (5, 13, 1, 2), (3, 64, 2, 1), (4, 8, 0, 0)])
def test_word_accesses_match_the_bit_rules(geometry):
    addr_width, data_width, spare_rows, spare_cols = geometry
    rng = random.Random(sum(geometry))
    words = 1 << addr_width
    for trial in range(40):
        faults = []
        for _ in range(rng.randrange(6)):
            a, b = rng.randrange(words), rng.randrange(data_width)
            other = rng.choice([x for x in range(words) if x != a])
            faults.append(rng.choice([
                mb.stuck_at(a, b, rng.randrange(2)),
                mb.transition(a, b, rng.randrange(2)),
                mb.coupling_invert((a, b), (other, rng.randrange(data_width)), rng.randrange(2)),
                mb.coupling_force((a, b), (other, rng.randrange(data_width)), rng.randrange(2), rng.randrange(2)),
                mb.decoder_also(a, other, rng.randrange(2)),
                mb.decoder_instead(a, other),
            ]))
            if spare_rows and rng.random() < 0.3:
                faults.append(mb.stuck_at(rng.randrange(spare_rows), b, rng.randrange(2), ROW))
            if spare_cols and rng.random() < 0.3:
                faults.append(mb.transition(a, rng.randrange(spare_cols), rng.randrange(2), COLUMN))
        words_wide = MemoryModel(addr_width, data_width, spare_rows, spare_cols, faults, rng=random.Random(trial))
        bit_wise = words_wide.copy()
        stage = RepairStage(tuple((rng.randrange(2), rng.randrange(words)) for _ in range(spare_rows)),
                            tuple((rng.randrange(2), rng.randrange(data_width + 2)) for _ in range(spare_cols)))
        words_wide.stage = bit_wise.stage = stage
        for _ in range(200):
            addr = rng.randrange(words)
            if rng.random() < 0.5:
                data = rng.getrandbits(data_width)
                words_wide.write(addr, data)
                bit_wise.write_bits(addr, data)
            else:
                assert words_wide.read(addr) == bit_wise.read_bits(addr)
            assert (words_wide.array, words_wide.row_cells, words_wide.col_cells) == \
                (bit_wise.array, bit_wise.row_cells, bit_wise.col_cells)


# =============================================================================
# Repair reference on hand-worked cases
# =============================================================================

def cells_of(*words):
    return {(addr, bit) for addr, bits in words for bit in bits}


@pytest.mark.parametrize("cells, spares, expected", [
    # nothing to repair
    (set(), (2, 2), Repair((), ())),
    # one cell: one spare, and a row before a column
    (cells_of((5, [3])), (2, 2), Repair((5,), ())),
    (cells_of((5, [3])), (0, 2), Repair((), (3,))),
    # two bits of one word: one row
    (cells_of((5, [3, 7])), (2, 2), Repair((5,), ())),
    # one bit at two addresses: one column beats two rows
    (cells_of((5, [3]), (9, [3])), (2, 2), Repair((), (3,))),
    # two unrelated cells: two rows beat a row and a column
    (cells_of((1, [0]), (2, [1])), (2, 2), Repair((1, 2), ())),
    # with one row the lower address takes it: row 1 and column 1, not row 2 and column 0
    (cells_of((1, [0]), (2, [1])), (1, 1), Repair((1,), (1,))),
    # a word with more failing bits than spare columns takes a row
    (cells_of((4, [0, 1, 2]), (7, [5])), (1, 2), Repair((4,), (5,))),
    # a bit failing at more addresses than spare rows takes a column
    (cells_of((1, [6]), (2, [6]), (3, [6]), (9, [0])), (2, 1), Repair((9,), (6,))),
    # the last address and the last bit
    (cells_of((15, [7])), (0, 1), Repair((), (7,))),
    (cells_of((15, [7])), (1, 0), Repair((15,), ())),
    # two full rows and two full columns
    (cells_of((2, range(8)), (11, range(8)), *[(a, [1, 6]) for a in range(16)]), (2, 2), Repair((2, 11), (1, 6))),
    # no spares at all
    (cells_of((3, [3])), (0, 0), None),
    # three words of three bits in distinct columns
    (cells_of((0, [0, 1, 2]), (1, [3, 4, 5]), (2, [6, 7, 0])), (2, 2), None),
    # three columns of three addresses
    (cells_of(*[(a, [0, 3, 5]) for a in (1, 4, 7)]), (2, 2), None),
    # must-repair columns leave a row for the rest
    (cells_of(*[(a, [2]) for a in range(5)], (6, [0, 7])), (1, 1), Repair((6,), (2,))),
])
def test_repair_by_hand(cells, spares, expected):
    assert repair_reference(cells, *spares) == expected
    if len({addr for addr, _ in cells}) <= 6:
        # the reference also agrees with the search over every address at this size
        assert brute_force_repair(cells, *spares, 4, 8) == expected


@pytest.mark.parametrize("spares", [(r, c) for r in range(3) for c in range(3)])
def test_repair_matches_brute_force(spares):
    # every allocation at a small geometry, random maps around the limit
    rng = random.Random(31 * spares[0] + spares[1])
    addr_width, data_width = 3, 5
    outcomes = {True: 0, False: 0}
    for _ in range(150):
        cells = set()
        for _ in range(rng.randint(0, 2 * (spares[0] + spares[1]) + 2)):
            cells.add((rng.randrange(1 << addr_width), rng.randrange(data_width)))
        expected = brute_force_repair(cells, *spares, addr_width, data_width)
        assert repair_reference(cells, *spares) == expected, sorted(cells)
        outcomes[expected is not None] += 1
    # both outcomes occur, so the comparison is not one-sided
    assert outcomes[True] > 10 and (outcomes[False] > 10 or spares == (2, 2))


def test_random_fault_maps_cover_both_outcomes():
    rng = random.Random(5)
    outcomes = set()
    for _ in range(200):
        faults = mb.random_fault_map(rng, 4, 8, 2, 2)
        cells = {(f.addr, f.bit) for f in faults}
        outcomes.add(repair_reference(cells, 2, 2) is not None)
        assert len(faults) <= mb.FAULT_SLOTS
    assert outcomes == {True, False}


# =============================================================================
# Runs
# =============================================================================

def two_memories(faults0=(), faults1=(), spare_rows=2, spare_cols=2):
    return [memory(faults0, spare_rows=spare_rows, spare_cols=spare_cols, seed=1),
            memory(faults1, spare_rows=spare_rows, spare_cols=spare_cols, seed=2)]


def test_run_codes_without_repair():
    result = simulate_run(two_memories([], [mb.stuck_at(3, 1, 1)]), 0b11, mb.SOLID, False, MARCH_C)
    assert result.codes == [mb.GOOD, mb.FAIL]
    assert result.fail_counts == [0, 3]
    assert result.first == (1, 3, 0x02)
    assert result.failed and not result.passed
    assert mb.mbist_result_word(result.codes) == 0x21
    assert mb.first_fail_words(result.first) == (1 | (1 << 1) | (3 << 4), 0x02, 0)
    assert mb.fails_words(result.fail_counts) == (3 << 16, 0)


def test_run_codes_with_repair():
    faults0 = [mb.stuck_at(3, 1, 1), mb.stuck_at(8, 1, 0)]
    faults1 = [mb.stuck_at(a, a % 8, 1) for a in (0, 5, 9)]
    memories = two_memories(faults0, faults1)
    result = simulate_run(memories, 0b11, mb.SOLID, True, MARCH_C)
    assert result.codes == [mb.REPAIRED, mb.REPAIRED]
    assert result.repairs == [Repair((), (1,)), Repair((0, 5), (1,))]
    assert result.stages[1] == RepairStage(((1, 0), (1, 5)), ((1, 1), (0, 0)))
    assert result.passed

    faults1 = [mb.stuck_at(a, b, 1) for a, b in ((0, 0), (1, 1), (2, 2), (3, 3), (4, 4))]
    result = simulate_run(two_memories([], faults1), 0b11, mb.SOLID, True, MARCH_C)
    assert result.codes == [mb.GOOD, mb.UNREPAIRABLE]
    assert result.stages[1] == RepairStage.empty(2, 2)


def test_fail_after_repair_from_a_spare_row_cell():
    memories = two_memories([mb.stuck_at(6, 2, 1), mb.stuck_at(0, 5, 0, region=ROW)])
    result = simulate_run(memories, 0b01, mb.CHECKERBOARD, True, MARCH_C)
    assert result.repairs[0] == Repair((6,), ())
    assert result.codes == [mb.FAIL_AFTER_REPAIR, mb.NOT_RUN]
    assert result.verify_passes[0].fails and result.fail_counts[0] == len(result.test_passes[0].fails)


def test_repair_en_clears_both_stages_of_a_good_memory():
    memories = two_memories()
    memories[0].stage = RepairStage(((1, 4), (0, 0)), ((0, 0), (0, 0)))
    result = simulate_run(memories, 0b01, mb.SOLID, True, MARCH_C)
    assert result.codes[0] == mb.GOOD
    assert result.stages[0] == result.staging[0] == RepairStage.empty(2, 2)


PREVIOUS = RepairStage(((1, 12), (0, 0)), ((1, 6), (0, 0)))
WRITTEN = RepairStage(((0, 0), (1, 3)), ((0, 0), (1, 2)))


def run_with_stages(faults, active, staging, repair_en=True, limits=None, background=mb.SOLID):
    memories = two_memories(faults)
    memories[0].stage = active
    return simulate_run(memories, 0b01, background, repair_en, MARCH_C, limits=limits,
                        staging=[staging, RepairStage.empty(2, 2)])


def test_repaired_copies_the_repair_into_staging():
    result = run_with_stages([mb.stuck_at(9, 4, 0)], PREVIOUS, PREVIOUS)
    assert result.codes[0] == mb.REPAIRED
    repaired = RepairStage(((1, 9), (0, 0)), ((0, 0), (0, 0)))
    assert result.stages[0] == result.staging[0] == repaired
    # the test pass saw the bare array, so the fault showed despite row 12 and column 6
    assert result.test_passes[0].fails and not result.verify_passes[0].fails


def test_test_pass_sees_the_bare_array():
    # the old repair would hide the fault, so a test pass on it would pass
    hidden = [mb.stuck_at(12, 0, 1)]
    result = run_with_stages(hidden, PREVIOUS, PREVIOUS)
    assert result.codes[0] == mb.REPAIRED and result.test_passes[0].fails
    result = run_with_stages(hidden, PREVIOUS, PREVIOUS, repair_en=False)
    assert result.codes[0] == mb.GOOD


@pytest.mark.parametrize("active", [PREVIOUS, RepairStage.empty(2, 2)])
def test_unrepairable_restores_active_from_staging(active):
    faults = [mb.stuck_at(a, a % 8, 1) for a in range(5)]
    result = run_with_stages(faults, active, WRITTEN)
    assert result.codes[0] == mb.UNREPAIRABLE
    assert result.stages[0] == result.staging[0] == WRITTEN


def test_fail_after_repair_restores_active_from_staging():
    faults = [mb.stuck_at(6, 2, 1), mb.stuck_at(0, 5, 0, region=ROW)]
    result = run_with_stages(faults, PREVIOUS, WRITTEN, background=mb.CHECKERBOARD)
    assert result.codes[0] == mb.FAIL_AFTER_REPAIR
    assert result.stages[0] == result.staging[0] == WRITTEN


def test_abort_in_either_pass_restores_active_from_staging():
    faults = [mb.stuck_at(9, 4, 0)]
    per_pass = mb.operation_count(MARCH_C, 4)
    for limit in (1, per_pass // 2, per_pass, per_pass + 1, 2 * per_pass - 1):
        result = run_with_stages(faults, PREVIOUS, WRITTEN, limits=[limit, 0])
        assert result.aborted and result.codes[0] == mb.NOT_RUN, limit
        assert result.stages[0] == result.staging[0] == WRITTEN, limit
    # the last request of the verify pass decides the memory, so its code stands
    result = run_with_stages(faults, PREVIOUS, WRITTEN, limits=[2 * per_pass, 0])
    assert result.codes[0] == mb.REPAIRED and not result.aborted


def test_abort_before_a_memory_starts_leaves_its_stages():
    result = run_with_stages([], PREVIOUS, WRITTEN, limits=[0, 0])
    assert result.aborted and result.codes == [mb.NOT_RUN, mb.NOT_RUN]
    assert result.stages[0] == PREVIOUS and result.staging[0] == WRITTEN


def test_without_repair_en_the_stages_stay():
    for faults in ([], [mb.stuck_at(9, 4, 0)], [mb.stuck_at(a, a % 8, 1) for a in range(5)]):
        result = run_with_stages(faults, PREVIOUS, WRITTEN, repair_en=False)
        assert result.codes[0] in (mb.GOOD, mb.FAIL)
        assert result.stages[0] == PREVIOUS and result.staging[0] == WRITTEN
        assert result.verify_passes[0] is None


def test_abort_limits():
    faults = [mb.stuck_at(2, 0, 1)]
    full = simulate_run(two_memories(faults, faults), 0b11, mb.SOLID, False, MARCH_C)
    per_memory = len(full.test_passes[0].requests)
    result = simulate_run(two_memories(faults, faults), 0b11, mb.SOLID, False, MARCH_C,
                          limits=[per_memory, 37])
    assert result.codes == [mb.FAIL, mb.NOT_RUN]
    assert result.aborted and not result.passed and not result.failed
    assert result.fail_counts[1] == sum(1 for f in full.test_passes[1].fails if f.index < 37)
    with pytest.raises(ValueError):
        simulate_run(two_memories(), 0b11, mb.SOLID, False, MARCH_C, limits=[10, 10])


def test_fail_count_register_saturates():
    assert mb.fails_words([0x12345, 7, 0, 1]) == (0xFFFF | (7 << 16), 1 << 16)


# =============================================================================
# Repair registers and chain
# =============================================================================

def test_repair_register_images():
    stage = RepairStage(((1, 0x3FF), (0, 0)), ((1, 31), (1, 0)))
    assert mb.repair_rows_word(stage) == 0x83FF
    assert mb.repair_cols_word(stage) == 0x809F
    assert mb.stage_from_words(0xFFFF83FF, 0x809F, 10, 32, 2, 2) == RepairStage(((1, 0x3FF), (1, 0x3FF)),
                                                                             ((1, 31), (1, 0)))
    # index bits at and above CW read zero: index 0x3F at DW 8 keeps three bits
    assert mb.stage_from_words(0, 0xBF3F, 4, 8, 0, 2) == RepairStage((), ((0, 7), (1, 7)))
    assert mb.cols_mask(8, 2) == 0x8787
    assert mb.cols_mask(13, 1) == 0x8F
    assert mb.cols_mask(64, 2) == 0xBFBF


def test_column_index_width():
    assert [mb.column_index_width(dw) for dw in (8, 9, 13, 16, 17, 32, 33, 64)] == [3, 4, 4, 4, 5, 5, 6, 6]


def test_chain_layout():
    # NUM_MEMS x (SR x (AW + 1) + SC x (CW + 1)), 68 bits in the default build
    assert mb.chain_length(2, 10, 32, 2, 2) == 68
    assert mb.chain_length(1, 4, 8, 0, 1) == 4
    assert mb.chain_length(1, 4, 64, 0, 1) == 7
    assert mb.chain_length(4, 14, 64, 2, 2) == 4 * (2 * 15 + 2 * 7)

    # bit 0 first: row 0 address LSB first, its enable, row 1, then column 0
    stage = RepairStage(((1, 0x5), (0, 0)), ((1, 0x6),))
    bits = mb.chain_bits([stage], 4, 8)
    assert bits == [1, 0, 1, 0, 1, 0, 0, 0, 0, 0, 0, 1, 1, 1]

    # memory 0 before memory 1
    first = RepairStage(((1, 1),), ())
    second = RepairStage(((0, 2),), ())
    assert mb.chain_bits([first, second], 2, 8) == [1, 0, 1, 0, 1, 0]

    rng = random.Random(3)
    for data_width in (8, 13, 32, 64):
        for _ in range(30):
            stages = [RepairStage(tuple((rng.randrange(2), rng.randrange(64)) for _ in range(2)),
                                  tuple((rng.randrange(2), rng.randrange(data_width)) for _ in range(2)))
                      for _ in range(2)]
            bits = mb.chain_bits(stages, 6, data_width)
            assert len(bits) == mb.chain_length(2, 6, data_width, 2, 2)
            assert mb.stages_from_chain(bits, 6, data_width, 2, 2) == stages
