# =============================================================================
# test_sn_coverage_gaps.py : requests that meet, list overflow, late aborts
# =============================================================================

import dataclasses

import cocotb
from cocotb.triggers import FallingEdge

import sn_model as sm
from sn_env import NODE_IDS, SnNetwork

import sn_mbist_model as mb
from sn_mbist_model import Element
from test_sn_mbist import queue_packet, repair_registers, setup, wait_requests

SN_CONFIGS = {"*": ["default"]}

W0 = (True, False)
R0 = (False, False)

# write zeros, then read them back in one back-to-back element
SHORT_PROGRAM = [Element(False, (W0,)), Element(False, (R0,))]

# requests of the last element that are left when the abort is queued
LEAD = 16


# =============================================================================
# STATUS access and a stray repair_update in the same cycle
# =============================================================================

async def stray_update_at(net, index, edge):
    """repair_update sampled at one edge, while the core runs, so it is stray.

    REPAIR_STRAY is set in the model before the model steps that edge, for a
    READ that samples in the next cycle, and again after it, because the set
    wins over a W1C write that commits at the same edge.
    """
    clock = net.node_clock(index)
    node = net.nodes[index]
    while net.edge[index] < edge - 1:
        await FallingEdge(clock)
    assert net.edge[index] == edge - 1, f"repair_update aimed at edge {edge}, edge {net.edge[index]} already passed"
    net.drive["repair_update"].set(index, 1, 1)
    node.sticky |= sm.STATUS_REPAIR_STRAY
    await FallingEdge(clock)
    net.drive["repair_update"].set(index, 1, 0)
    node.sticky |= sm.STATUS_REPAIR_STRAY


async def clear_stray(net, node_id):
    await net.write_ok(node_id, sm.REG_STATUS, sm.STATUS_REPAIR_STRAY)
    status = await net.read_ok(node_id, sm.REG_STATUS)
    assert not status & sm.STATUS_REPAIR_STRAY, f"node {node_id}: REPAIR_STRAY still set, STATUS 0x{status:x}"


@cocotb.test()
async def test_status_meets_update(dut):
    net = SnNetwork(dut, seed=301)
    await net.start()
    index = 0
    node_id = NODE_IDS[index]
    params = net.node_params[index]

    # READ of STATUS: the value of the cycle after the header, so an update
    # sampled in that cycle is not seen
    for offset in range(-2, 3):
        await clear_stray(net, node_id)
        words = sm.read_packet(params, node_id, sm.REG_STATUS)
        last, sending = await queue_packet(net, index, words)
        header_edge = last - len(words) + params.header_words
        update_edge = header_edge + 1 + offset
        await stray_update_at(net, index, update_edge)
        output = await sending
        net.check()
        data = [word for _, _, word in output]
        value = sm.join_words(data[params.header_words:params.header_words + params.data_words], params.bus_width)
        seen = bool(value & sm.STATUS_REPAIR_STRAY)
        cocotb.log.info("READ sampled after edge %d, update at edge %d: REPAIR_STRAY %d", header_edge, update_edge,
                        seen)
        assert seen == (update_edge <= header_edge), (f"READ of STATUS with its header at edge {header_edge} and"
                                                      f" repair_update at edge {update_edge}: REPAIR_STRAY {seen}")

    # W1C write of REPAIR_STRAY: the update at the commit edge wins
    for offset in range(-2, 3):
        await clear_stray(net, node_id)
        await stray_update_at(net, index, net.edge[index] + 2)
        words = sm.write_packet(params, node_id, sm.REG_STATUS, sm.STATUS_REPAIR_STRAY)
        commit, sending = await queue_packet(net, index, words)
        await stray_update_at(net, index, commit + offset)
        output = await sending
        net.check()
        status_word = output[-1][2]
        assert status_word & sm.STATUS_TAKEN and not status_word & sm.STATUS_REFUSED, \
            f"STATUS write answered 0x{status_word:x}"
        status = await net.read_ok(node_id, sm.REG_STATUS)
        seen = bool(status & sm.STATUS_REPAIR_STRAY)
        cocotb.log.info("W1C commit at edge %d, update at edge %d: REPAIR_STRAY %d", commit, commit + offset, seen)
        assert seen == (offset >= 0), (f"W1C of REPAIR_STRAY at edge {commit} with repair_update at edge"
                                       f" {commit + offset}: REPAIR_STRAY {seen}")
    net.check()


# =============================================================================
# Fail list overflow
# =============================================================================

@cocotb.test()
async def test_fail_list_overflow(dut):
    """Sparse cells, one more than the analysis can hold, make the memory unrepairable."""
    net, bench = await setup(dut, seed=302)
    index = 0
    node_id = NODE_IDS[index]
    cells = 2 * bench.spare_rows * bench.spare_cols + 1
    assert cells <= min(bench.words, bench.data_width), "the geometry has no room for the sparse cells"
    faults = [mb.stuck_at(2 * k % bench.words, (3 * k + 1) % bench.data_width, k % 2) for k in range(cells)]
    bench.set_faults(index, 0, faults)
    await bench.configure(node_id, 1, mb.CHECKERBOARD, True, mb.MARCH_C_MINUS)
    results = await bench.run([node_id])
    result = results[node_id]
    found = mb.failing_cells(result.test_passes[0].fails)
    assert len(found) == cells, f"March C- found {len(found)} of the {cells} stuck cells"
    assert mb.repair_reference(found, bench.spare_rows, bench.spare_cols) is None
    assert result.codes[0] == mb.UNREPAIRABLE, f"memory 0 is {mb.CODE_NAMES[result.codes[0]]}"
    await bench.check_registers(index, repair_registers(bench))
    net.check()


# =============================================================================
# ABORT across the end of a pass
# =============================================================================

def engine_requests(bench, index, run, mem=0):
    return [r for r in bench.requests[index][mem][run.first_request[mem]:] if not r.functional]


async def start_and_abort(bench, index, last_number, offset):
    """BIST_START, then an ABORT that commits offset edges after the edge of
    request last_number, which the element of back-to-back reads issues."""
    net = bench.net
    node_id = NODE_IDS[index]
    clock = net.node_clock(index)
    await bench.start(node_id)
    run = bench.runs[index]
    seen = len(engine_requests(bench, index, run))
    await wait_requests(bench, index, 0, last_number - LEAD + 1 - seen)
    requests = engine_requests(bench, index, run)
    last_edge = requests[last_number - LEAD].edge + LEAD

    words = sm.write_packet(net.node_params[0], node_id, mb.REG_COMMAND, mb.CMD_ABORT)
    target = last_edge + offset
    while net.edge[index] < target - len(words) - 2 - index:
        await FallingEdge(clock)
    commit, sending = await queue_packet(net, index, words)
    assert commit == target, f"ABORT aimed at edge {target}, queued for edge {commit}"
    output = await sending
    net.check()
    status = output[-1][2]
    assert status & sm.STATUS_TAKEN and not status & sm.STATUS_REFUSED, f"ABORT status word 0x{status:x}"
    assert run.abort_edge == target, f"the model took the ABORT at edge {run.abort_edge}, expected {target}"


async def finish_either(bench, index, mem=0):
    """Ends a run whose ABORT came after the last request of a pass.

    The memory's code stands if the ABORT came no earlier than the cycle in
    which its last pass was decided, and it reads NOT_RUN otherwise. The
    datasheet does not give that cycle, so both outcomes are built from the
    model, and mbist_pass and mbist_fail tell them apart. Returns the
    outcome's name.
    """
    net = bench.net
    node_id = NODE_IDS[index]
    run = bench.runs[index]
    run.end_edge = await bench.wait_end(index, run)
    await FallingEdge(net.node_clock(index))
    run.engine = bench.engine_requests(index, run)
    limits = [len(requests) for requests in run.engine]
    memories = [bench.memory_model(run.snapshots[m], run.stages[m], run.faults[m]) for m in range(bench.num_mems)]
    standing = mb.simulate_run(memories, run.select, run.background, run.repair_en, run.elements, limits,
                               staging=run.staging)
    if standing.aborted:
        # the engine stopped before the pass's last request
        name, run.result = "stopped", standing
    else:
        codes = list(standing.codes)
        codes[mem] = mb.NOT_RUN
        stages = list(standing.stages)
        staging = list(standing.staging)
        if run.repair_en:
            stages[mem] = run.staging[mem]
            staging[mem] = run.staging[mem]
        stopped = dataclasses.replace(standing, codes=codes, stages=stages, staging=staging, aborted=True,
                                      passed=False, failed=False)
        assert (standing.passed, standing.failed) != (False, False), "the case leaves the two outcomes alike"

        pins = (int(net.dut.mbist_pass.value) >> index & 1, int(net.dut.mbist_fail.value) >> index & 1)
        outcomes = {"stopped": stopped, "standing": standing}
        name = next((name for name, result in outcomes.items()
                     if (int(result.passed), int(result.failed)) == pins), None)
        assert name is not None, f"node {node_id}: mbist_pass and mbist_fail {pins} fit neither outcome"
        run.result = outcomes[name]
    bench.check_requests(index, run)
    bench.update_model(index, run)
    bench.check_pins(index, run)
    await bench.check_registers(index, repair_registers(bench))
    return name


async def sweep_pass_end(bench, index, last_number, offsets, outcomes):
    """ABORT at each offset after the pass's last request, outcomes by offset."""
    for offset in offsets:
        if offset not in outcomes:
            await start_and_abort(bench, index, last_number, offset)
            outcomes[offset] = await finish_either(bench, index)
    return outcomes


def check_threshold(outcomes, what):
    """The outcome changes once, from NOT_RUN to the standing code; returns
    the first offset at which the code stands."""
    names = [outcomes[offset] for offset in sorted(outcomes)]
    cocotb.log.info("%s: %s", what, ", ".join(f"{o}:{outcomes[o]}" for o in sorted(outcomes)))
    assert "stopped" in names and "standing" in names, f"{what}: one outcome only, {names}"
    first = names.index("standing")
    assert all(name == "standing" for name in names[first:]), f"{what}: the outcome changed back, {outcomes}"
    return sorted(outcomes)[first]


async def bisect_threshold(bench, index, last_number, outcomes):
    """More offsets between the last NOT_RUN and the first standing code,
    until the two are adjacent."""
    while True:
        offsets = sorted(outcomes)
        low = max((o for o in offsets if outcomes[o] == "stopped"), default=None)
        high = min((o for o in offsets if outcomes[o] == "standing" and (low is None or o > low)), default=None)
        if low is None or high is None or high - low <= 1:
            return outcomes
        await sweep_pass_end(bench, index, last_number, [(low + high) // 2], outcomes)


@cocotb.test()
async def test_abort_across_pass_end(dut):
    net, bench = await setup(dut, seed=303)
    index = 0
    node_id = NODE_IDS[index]
    per_pass = mb.operation_count(SHORT_PROGRAM, bench.addr_width)
    assert per_pass // len(SHORT_PROGRAM) > LEAD, "the read element is shorter than the lead"
    bench.set_faults(index, 0, [mb.stuck_at(bench.words // 2 + 1, bench.data_width // 2, 1)])

    # The end of a clean run gives the span of the analysis and the exit
    await bench.configure(node_id, 1, mb.SOLID, False, SHORT_PROGRAM)
    await bench.run([node_id])
    run = bench.runs[index]
    requests = engine_requests(bench, index, run)
    exit_span = run.end_edge - requests[-1].edge
    cocotb.log.info("mbist_active falls %d edges after the last request", exit_span)

    # test pass only, FAIL: the drain, the analysis, the decision and the exit
    outcomes = await sweep_pass_end(bench, index, per_pass - 1, list(range(-1, bench.read_latency + 4))
                                    + [exit_span - 4], {})
    await bisect_threshold(bench, index, per_pass - 1, outcomes)
    threshold = check_threshold(outcomes, "FAIL after the test pass")
    cocotb.log.info("the FAIL code stands for an ABORT %d edges after the last read", threshold)

    # REPAIR_EN: the repair is found after the analysis, and the verify pass follows
    await bench.configure(node_id, 1, mb.SOLID, True, SHORT_PROGRAM)
    await bench.run([node_id])
    run = bench.runs[index]
    requests = engine_requests(bench, index, run)
    assert len(requests) == 2 * per_pass, f"{len(requests)} requests in a repaired run, two passes expected"
    verify_gap = requests[per_pass].edge - requests[per_pass - 1].edge
    cocotb.log.info("the verify pass starts %d edges after the test pass", verify_gap)

    # across the analysis: every ABORT before the verify pass ends leaves NOT_RUN
    offsets = sorted(set(range(-1, bench.read_latency + 4)) | set(range(verify_gap - 6, verify_gap + 2)))
    for offset in offsets:
        await start_and_abort(bench, index, per_pass - 1, offset)
        result = await bench.finish(index)
        assert result.codes[0] == mb.NOT_RUN, f"ABORT {offset} edges after the test pass: {result.codes}"
        await bench.check_registers(index, repair_registers(bench))

    # across the end of the verify pass: REPAIRED stands from the decision on
    outcomes = await sweep_pass_end(bench, index, 2 * per_pass - 1, list(range(-1, bench.read_latency + 6)), {})
    threshold = check_threshold(outcomes, "REPAIRED after the verify pass")
    cocotb.log.info("the REPAIRED code stands for an ABORT %d edges after the last read", threshold)
    net.check()
