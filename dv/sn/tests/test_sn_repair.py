# =============================================================================
# test_sn_repair.py : redundancy analysis, repair stages and repair chain
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import sn_model as sm
from sn_env import NODE_IDS, NODES, build_params, field_of

import sn_mbist_model as mb
from sn_mbist_model import Element
from test_sn_mbist import (SYNC_EDGES, W0, R0, check_release, describe, log_results, memories, queue_packet,
                           random_fault, repair_registers, setup, wait_requests)

SN_CONFIGS = {
    "*": ["default", "w8", "w32"],
    "test_repair_random_maps": ["default", "w8", "w32", "mem1k", "r0c0", "r0c1", "r0c2", "r1c0", "r1c1", "r2c0"],
    "test_repair_directed": ["default", "w8", "w32", "r0c0", "r0c2", "r2c0"],
}


# =============================================================================
# Repair chain and update
# =============================================================================

class RepairChain:
    """Shifts one node's chain and keeps the node model's staging stages in step."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.net = bench.net
        self.shifts = 0

    @property
    def length(self):
        bench = self.bench
        return mb.chain_length(bench.num_mems, bench.addr_width, bench.data_width, bench.spare_rows,
                               bench.spare_cols)

    def model_bits(self):
        bench = self.bench
        return mb.chain_bits([bench.staging_stage(self.index, m) for m in range(bench.num_mems)], bench.addr_width,
                             bench.data_width)

    def set_model_bits(self, bits):
        bench = self.bench
        node = self.net.nodes[self.index]
        for mem, stage in enumerate(mb.stages_from_chain(bits, bench.addr_width, bench.data_width,
                                                         bench.spare_rows, bench.spare_cols)):
            node.repair_rows[mem] = mb.repair_rows_word(stage)
            node.repair_cols[mem] = mb.repair_cols_word(stage)

    def take(self, bits):
        """The model takes shifts that the node took."""
        chain = self.model_bits()
        for bit in bits:
            chain = chain[1:] + [bit]
            self.shifts += 1
        self.set_model_bits(chain)

    async def shift(self, bits, ignored=False):
        """One bit per clk edge in at repair_si; returns the bits seen on repair_so."""
        dut = self.net.dut
        clock = self.net.node_clock(self.index)
        chain = self.model_bits()
        seen = []
        for bit in bits:
            await FallingEdge(clock)
            out = field_of(dut.repair_so, self.index, 1)
            seen.append(out)
            assert out == chain[0], (f"node {NODE_IDS[self.index]}: repair_so {out} after {self.shifts} shifts,"
                                     f" chain model {chain[0]}")
            self.net.drive["repair_si"].set(self.index, 1, bit)
            self.net.drive["repair_shift"].set(self.index, 1, 1)
            await RisingEdge(clock)
            if not ignored:
                chain = chain[1:] + [bit]
                self.set_model_bits(chain)
                self.shifts += 1
        await FallingEdge(clock)
        self.net.drive["repair_shift"].set(self.index, 1, 0)
        self.net.drive["repair_si"].set(self.index, 1, 0)
        return seen


async def drive_edges(bench, index, plan):
    """Drives the repair inputs so that edge e samples the levels in plan[e]
    and every other edge samples them low."""
    net = bench.net
    clock = net.node_clock(index)
    names = {name for levels in plan.values() for name in levels}
    first = True
    while True:
        await FallingEdge(clock)
        upcoming = net.edge[index] + 1
        assert not first or upcoming <= min(plan), f"plan from edge {min(plan)}, the next edge is {upcoming}"
        first = False
        levels = plan.get(upcoming, {})
        for name in names:
            net.drive[name].set(index, 1, levels.get(name, 0))
        if upcoming > max(plan):
            return


async def pulse_update(bench, index):
    """One repair_update pulse from the next falling edge; returns the edge that samples it."""
    clock = bench.net.node_clock(index)
    await FallingEdge(clock)
    edge = bench.net.edge[index] + 1
    await drive_edges(bench, index, {edge + 1: {"repair_update": 1}})
    return edge + 1


def take_update(bench, index):
    """The node model copies every staging stage into its active stage."""
    node = bench.net.nodes[index]
    node.active_rows = list(node.repair_rows)
    node.active_cols = list(node.repair_cols)


def stray(bench, index):
    bench.net.nodes[index].sticky |= sm.STATUS_REPAIR_STRAY


def random_stage(rng, bench):
    rows = tuple((rng.randrange(2), rng.randrange(bench.words)) for _ in range(bench.spare_rows))
    cols = tuple((rng.randrange(2), rng.randrange(bench.data_width)) for _ in range(bench.spare_cols))
    return mb.RepairStage(rows, cols)


def fresh_stage(rng, bench, index, mem):
    """A random stage apart from the memory's active and staging stages."""
    empty = mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)
    stage = random_stage(rng, bench)
    for _ in range(100):
        if stage not in (bench.active_stage(index, mem), bench.staging_stage(index, mem)):
            return stage
        stage = random_stage(rng, bench)
    return empty


async def write_staging(bench, index, stages, settle=True, pace=None):
    net = bench.net
    for mem, stage in enumerate(stages):
        for reg, value in ((mb.repair_rows_reg(mem), mb.repair_rows_word(stage)),
                           (mb.repair_cols_reg(mem), mb.repair_cols_word(stage))):
            await net.write_ok(NODE_IDS[index], reg, value, settle=settle, pace=pace)


def ports_unchanged(bench, index, since_edge, expected, what):
    for edge, stages in bench.repair_samples[index]:
        if edge >= since_edge:
            assert stages == expected, f"node {NODE_IDS[index]}: repair ports changed at edge {edge} {what}"


def release_errors(bench, index, seen, since):
    """Release timing with Y the edge at which the collars return: no
    request from since to Y, the first functional one after edge Y, core_clk
    from edge Y + 2 and core_reset_req low from edge Y + 3."""
    ports = bench.net.ports[index]
    errors = []
    pulses = [edge for edge in range(since, seen + 5) if ports.core_clk[ports.at(edge)]]
    if pulses != [seen + 2, seen + 3, seen + 4]:
        errors.append(f"core_clk pulses at edges {pulses}, expected {[seen + 2, seen + 3, seen + 4]}")
    levels = [ports.reset_req[ports.at(edge)] for edge in (seen + 2, seen + 3)]
    if levels != [1, 0]:
        errors.append(f"core_reset_req after edges {seen + 2} and {seen + 3} is {levels}, expected [1, 0]")
    for mem in range(bench.num_mems):
        passed = [r.edge for r in bench.requests[index][mem] if r.edge >= since]
        if passed[:1] != [seen]:
            errors.append(f"memory {mem}: first request after the reset at edge {passed[:1]}, expected {seen}")
    return [f"node {NODE_IDS[index]}, collars due at edge {seen}: {error}" for error in errors]


# =============================================================================
# Random fault maps
# =============================================================================

@cocotb.test()
async def test_repair_random_maps(dut):
    # the ports are sampled every cycle, which only short memories afford
    net, bench = await setup(dut, seed=201, watch_repair=build_params()["MEM_ADDR_WIDTH"] < 8)
    rng = random.Random(201)
    runs = 1 if bench.addr_width >= 8 else 8
    empty = mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)
    outcomes = set()
    for number in range(runs):
        mixed = number % 4 == 3
        for index, mem in memories(bench):
            if rng.random() < 0.15:
                faults = []
            elif mixed:
                faults = [random_fault(rng, bench) for _ in range(rng.randint(1, 3))]
                if bench.spare_rows and rng.random() < 0.5:
                    faults.append(mb.stuck_at(rng.randrange(bench.spare_rows), rng.randrange(bench.data_width),
                                              rng.randrange(2), mb.ROW))
            else:
                faults = mb.random_fault_map(rng, bench.addr_width, bench.data_width, bench.spare_rows,
                                             bench.spare_cols)
            bench.set_faults(index, mem, faults)
            cocotb.log.info("run %d node %d memory %d: %s", number, NODE_IDS[index], mem, describe(faults))

        # a new staging repair in some nodes, applied in a few, so the two stages often differ
        for index, node_id in enumerate(NODE_IDS):
            if bench.spare_rows + bench.spare_cols and rng.random() < 0.5:
                await write_staging(bench, index, [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)],
                                    pace=3)
                if rng.random() < 0.3:
                    await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY)
        for node_id in NODE_IDS:
            await bench.configure(node_id, (1 << bench.num_mems) - 1, rng.randrange(4), True)
        results = await bench.run(check=False)
        log_results(results)
        for index, node_id in enumerate(NODE_IDS):
            await bench.check_registers(index, repair_registers(bench))
            result = results[node_id]
            run = bench.runs[index]
            if bench.watch_repair:
                check_pass_ports(bench, index, run)
            for mem in range(bench.num_mems):
                code = result.codes[mem]
                outcomes.add(code)
                cells = mb.failing_cells(result.test_passes[mem].fails)
                reference = mb.repair_reference(cells, bench.spare_rows, bench.spare_cols)
                faults = bench.faults[index][mem]
                stages = (result.stages[mem], result.staging[mem])
                if not mixed:
                    # March C- finds every stuck cell of the bare array
                    assert cells == {(f.addr, f.bit) for f in faults}, f"node {node_id} memory {mem}: cells {cells}"
                if not cells:
                    assert code == mb.GOOD and stages == (empty, empty)
                elif reference is None:
                    assert code == mb.UNREPAIRABLE and stages == (run.staging[mem],) * 2
                elif code == mb.REPAIRED:
                    repaired = mb.RepairStage.from_repair(reference, bench.spare_rows, bench.spare_cols)
                    assert stages == (repaired, repaired)
                else:
                    assert mixed and code == mb.FAIL_AFTER_REPAIR and stages == (run.staging[mem],) * 2
    cocotb.log.info("outcomes %s", sorted(mb.CODE_NAMES[c] for c in outcomes))
    if bench.spare_rows + bench.spare_cols and runs > 4:
        assert {mb.REPAIRED, mb.UNREPAIRABLE} <= outcomes, "random maps missed an outcome"
    net.check()


# =============================================================================
# Directed repair cases
# =============================================================================

@cocotb.test()
async def test_repair_directed(dut):
    net, bench = await setup(dut, seed=202)
    rng = random.Random(202)
    sr, sc = bench.spare_rows, bench.spare_cols
    last_addr, last_bit = bench.words - 1, bench.data_width - 1
    slots = memories(bench)

    # cases, each one memory's faults
    word_addr = 5
    wide_word = [mb.stuck_at(word_addr, b, b % 2) for b in range(min(sc + 1, bench.data_width))]
    column_bit = 3
    tall_column = [mb.stuck_at(a, column_bit, 1) for a in range(2, 2 + sr + 1)]
    corner = [mb.stuck_at(last_addr, last_bit, 0)]
    repairable = [mb.stuck_at(7, 1, 1)] if sr + sc else []
    unrepairable = [mb.stuck_at(a, a % bench.data_width, 1) for a in range(sr + sc + 1)]
    spare_fault = []
    if sr:
        spare_fault = [mb.stuck_at(9, 2, 0), mb.stuck_at(0, 6 % bench.data_width, 1, mb.ROW)]
    elif sc:
        spare_fault = [mb.stuck_at(9, 2, 0), mb.stuck_at(4, 0, 0, mb.COLUMN)]
    decoder = [mb.decoder_instead(3, 12)]
    cases = [("word wider than the spare columns", wide_word), ("column taller than the spare rows", tall_column),
             ("last address and bit", corner), ("repairable", repairable), ("unrepairable", unrepairable),
             ("spare cell fault", spare_fault), ("decoder fault", decoder)]

    codes = {}
    for start in range(0, len(cases), len(slots)):
        batch = cases[start:start + len(slots)]
        for (index, mem), (name, faults) in zip(slots, batch + [("clean", [])] * len(slots)):
            bench.set_faults(index, mem, faults)
            cocotb.log.info("node %d memory %d, %s: %s", NODE_IDS[index], mem, name, describe(faults))

        # an earlier repair: applied in node 0, only staged in node 1
        if sr + sc:
            for index in (0, 1):
                await write_staging(bench, index, [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)])
            await net.write_ok(NODE_IDS[0], mb.REG_COMMAND, mb.CMD_APPLY)
        for node_id in NODE_IDS:
            await bench.configure(node_id, (1 << bench.num_mems) - 1, mb.CHECKERBOARD, True)
        results = await bench.run()
        log_results(results)
        for (index, mem), (name, _) in zip(slots, batch):
            result = results[NODE_IDS[index]]
            codes[name] = result.codes[mem]
            await bench.check_registers(index, repair_registers(bench))

    # the outcomes a user expects of these cases
    expected = {
        "word wider than the spare columns": mb.REPAIRED if sr else mb.UNREPAIRABLE,
        "column taller than the spare rows": mb.REPAIRED if sc else mb.UNREPAIRABLE,
        "last address and bit": mb.REPAIRED if sr + sc else mb.UNREPAIRABLE,
        "unrepairable": mb.UNREPAIRABLE,
        "spare cell fault": mb.FAIL_AFTER_REPAIR,
        "decoder fault": mb.REPAIRED if sr >= 2 else mb.UNREPAIRABLE,
    }
    if repairable:
        expected["repairable"] = mb.REPAIRED
    if not spare_fault:
        expected.pop("spare cell fault")
    for name, code in expected.items():
        assert codes[name] == code, f"{name}: {mb.CODE_NAMES[codes[name]]}, expected {mb.CODE_NAMES[code]}"

    # two memories of one node with different outcomes
    if bench.num_mems > 1 and sr + sc:
        bench.clear_faults()
        bench.set_faults(0, 0, repairable)
        bench.set_faults(0, 1, unrepairable)
        await bench.configure(NODE_IDS[0], 0b11, mb.SOLID, True)
        results = await bench.run([NODE_IDS[0]])
        assert results[NODE_IDS[0]].codes[:2] == [mb.REPAIRED, mb.UNREPAIRABLE]
        await bench.check_registers(0, repair_registers(bench))
        assert field_of(dut.mbist_fail, 0, 1), "one memory is unrepairable, mbist_fail must be set"
    net.check()


# =============================================================================
# Stages through the passes, and abort in each pass
# =============================================================================

def check_pass_ports(bench, index, run):
    """The repair ports at every request: bare array in the test pass, the
    found repair in the verify pass."""
    samples = dict(bench.repair_samples[index])
    result = run.result
    empty = mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)
    for mem in range(bench.num_mems):
        test = result.test_passes[mem]
        if test is None:
            continue
        count = len(test.requests)
        repair = result.repairs[mem]
        verify = mb.RepairStage.from_repair(repair, bench.spare_rows, bench.spare_cols) if repair else None
        for number, request in enumerate(run.engine[mem]):
            expected = empty if number < count else verify
            seen = samples[request.edge][mem]
            assert seen == expected, (f"node {NODE_IDS[index]} memory {mem} request {number} at edge {request.edge}:"
                                      f" repair ports {seen}, expected {expected}")


@cocotb.test()
async def test_repair_abort_each_pass(dut):
    net, bench = await setup(dut, seed=203, watch_repair=True)
    rng = random.Random(203)
    index = 2
    node_id = NODE_IDS[index]
    program = mb.decode_program(mb.MARCH_C_MINUS)
    per_pass = mb.operation_count(program, bench.addr_width)
    bench.set_faults(index, 0, [mb.stuck_at(6, 1, 1)])
    await bench.configure(node_id, 1, mb.SOLID, True)

    # a full run leaves the repair in both stages
    await bench.run([node_id])
    check_pass_ports(bench, index, bench.runs[index])
    loaded = bench.active_stage(index, 0)
    assert loaded != mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)
    assert bench.staging_stage(index, 0) == loaded

    # with another repair staged, an abort in either pass restores the active stage from it
    for point in ("test", "verify"):
        written = fresh_stage(rng, bench, index, 0)
        await write_staging(bench, index, [written] + [bench.staging_stage(index, m)
                                                        for m in range(1, bench.num_mems)])
        await bench.start(node_id)
        offset = 0 if point == "test" else per_pass
        await wait_requests(bench, index, 0, offset + rng.randrange(per_pass // 4, per_pass // 2))
        await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_ABORT, settle=False)
        result = await bench.finish(index)
        cocotb.log.info("abort in the %s pass: %s after %d requests", point, mb.CODE_NAMES[result.codes[0]],
                        len(bench.runs[index].engine[0]))
        assert result.aborted and result.codes[0] == mb.NOT_RUN
        assert result.stages[0] == result.staging[0] == written
        check_pass_ports(bench, index, bench.runs[index])
        await bench.check_registers(index, repair_registers(bench))
        check_release(bench, index, bench.runs[index])
    net.check()


# =============================================================================
# Repair chain and packets while the core runs
# =============================================================================

@cocotb.test()
async def test_repair_chain_functional(dut):
    net, bench = await setup(dut, seed=204, watch_repair=True)
    rng = random.Random(204)
    index = 1
    node_id = NODE_IDS[index]
    chain = RepairChain(bench, index)
    active = bench.port_stages(index)
    since = net.edge[index]

    # functional reads run all along
    for mem in range(bench.num_mems):
        bench.drive_functional(index, mem, 1, False, rng.randrange(bench.words))

    # packets write the staging stages, the ports keep the active ones
    await write_staging(bench, index, [random_stage(rng, bench) for _ in range(bench.num_mems)])
    await bench.check_registers(index, repair_registers(bench))

    # shift the chain out and a new repair in, the old bits come out first
    old = chain.model_bits()
    assert len(old) == chain.length
    cocotb.log.info("chain of %d bits", chain.length)
    new_stages = [random_stage(rng, bench) for _ in range(bench.num_mems)]
    new = mb.chain_bits(new_stages, bench.addr_width, bench.data_width)
    seen = await chain.shift(new)
    assert seen == old, "the chain did not return its old contents"
    assert [bench.staging_stage(index, m) for m in range(bench.num_mems)] == new_stages
    await bench.check_registers(index, repair_registers(bench))

    # a write with repair_shift high in its commit cycle is refused
    shifting = cocotb.start_soon(chain.shift([rng.randrange(2) for _ in range(60)]))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    taken, refused = await net.write(node_id, mb.repair_rows_reg(0), 0)
    await shifting
    assert taken and refused, "REPAIR_ROWS write with repair_shift high was not refused"
    await bench.check_registers(index, repair_registers(bench))
    ports_unchanged(bench, index, since, active, "while the core runs")
    for mem in range(bench.num_mems):
        bench.drive_functional(index, mem, 0)
    net.check()


@cocotb.test()
async def test_repair_chain_during_run(dut):
    net, bench = await setup(dut, seed=205, watch_repair=True)
    rng = random.Random(205)
    index = 0
    node_id = NODE_IDS[index]
    chain = RepairChain(bench, index)

    # both stages apart and failing memories: a run without REPAIR_EN touches neither stage
    await write_staging(bench, index, [random_stage(rng, bench) for _ in range(bench.num_mems)])
    await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY)
    await write_staging(bench, index, [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)])
    for mem in range(bench.num_mems):
        bench.set_faults(index, mem, [random_fault(rng, bench, mb.STUCK)])

    # repair_shift is ignored while a run is active
    await bench.configure(node_id, (1 << bench.num_mems) - 1, mb.SOLID, False)
    await bench.start(node_id)
    await wait_requests(bench, index, 0, 4)
    await chain.shift([rng.randrange(2) for _ in range(12)], ignored=True)
    result = await bench.finish(index)
    assert all(code == mb.FAIL for code in result.codes), result.codes
    await bench.check_registers(index, repair_registers(bench))
    net.check()


# =============================================================================
# Release after reset
# =============================================================================

def chain_load(rng, bench):
    """Random stages whose chain bit 0 is zero, and their chain bits."""
    while True:
        stages = [random_stage(rng, bench) for _ in range(bench.num_mems)]
        bits = mb.chain_bits(stages, bench.addr_width, bench.data_width)
        if not bits[0]:
            return stages, bits


def shift_plan(first_edge, bits):
    return {first_edge + offset: {"repair_shift": 1, "repair_si": bit} for offset, bit in enumerate(bits)}


async def copy_errors(bench, index, edge, before, after):
    """The repair ports show before after edge - 1 and after from edge on."""
    while bench.repair_samples[index][-1][0] <= edge:
        await FallingEdge(bench.net.node_clock(index))
    samples = dict(bench.repair_samples[index])
    seen = (samples.get(edge - 1), samples.get(edge))
    if seen != (before, after):
        return [f"node {NODE_IDS[index]}: repair ports around the repair_update at edge {edge} were {seen},"
                f" expected {(before, after)}"]
    return []


@cocotb.test()
async def test_repair_power_up_wait(dut):
    net, bench = await setup(dut, seed=206, watch_repair=True, repair_wait=(1 << NODES) - 1, release=False)
    rng = random.Random(206)
    dut = net.dut
    clock = net.node_clock(0)
    for index, mem in memories(bench):
        bench.drive_functional(index, mem, 1, False, rng.randrange(bench.words))

    # net.start drives rst_n just after an edge, so the next edge samples it high first
    await FallingEdge(clock)
    first_high = net.edge[0] + 1

    # Node 0's fuse controller starts one edge early with a one, and node 1
    # pulses repair_update at that edge. Both pulses must be ignored.
    chain = RepairChain(bench, 0)
    stages, bits = chain_load(rng, bench)
    plan = {first_high + 1: {"repair_shift": 1, "repair_si": 1}}
    plan.update(shift_plan(first_high + 2, bits[1:]))
    early_update = cocotb.start_soon(drive_edges(bench, 1, {first_high + 1: {"repair_update": 1}}))
    await drive_edges(bench, 0, plan)
    await early_update
    chain.take(bits[1:])
    assert bench.first_sampled_high(0, "rst_n", 0) == first_high, "rst_n sampled high at another edge"
    assert [bench.staging_stage(0, m) for m in range(bench.num_mems)] == stages

    # the release holds every core until its repair_update
    await net.cycles(150)
    for index in range(NODES):
        ports = net.ports[index]
        late = len(ports.edges) - 100
        assert all(ports.reset_req[late:]), f"node {NODE_IDS[index]}: core_reset_req fell before repair_update"
        assert not any(ports.core_clk[late:]), f"node {NODE_IDS[index]}: core_clk ran before repair_update"
        bench.check_repair_ports(index, "after reset")
    for node_id in NODE_IDS:
        status = await net.read_ok(node_id, mb.REG_STATUS)
        assert status & mb.STATUS_BUSY, f"node {node_id}: STATUS 0x{status:x} not busy while waiting"
        assert not status & mb.STATUS_REPAIR_STRAY, f"node {node_id}: STATUS 0x{status:x} with REPAIR_STRAY"

    # node 1 loads by the chain, node 2 by packets
    for index in (1, 2):
        stages = [random_stage(rng, bench) for _ in range(bench.num_mems)]
        if index == 1:
            await RepairChain(bench, index).shift(mb.chain_bits(stages, bench.addr_width, bench.data_width))
        else:
            await write_staging(bench, index, stages, settle=False)
        assert field_of(dut.core_reset_req, index, 1), "core_reset_req fell during the load"
        bench.check_repair_ports(index, "before repair_update")
    for index in range(NODES):
        await bench.check_registers(index, repair_registers(bench))

    # The acknowledge was seen long ago, so the collars return at the update's edge
    errors = []
    for index in range(NODES):
        before = bench.port_stages(index)
        edge = await pulse_update(bench, index)
        take_update(bench, index)
        await net.settle(NODE_IDS[index])
        after = [bench.active_stage(index, m) for m in range(bench.num_mems)]
        errors += await copy_errors(bench, index, edge, before, after)
        errors += release_errors(bench, index, edge, first_high)
        cocotb.log.info("node %d: repair_update at edge %d", NODE_IDS[index], edge)
        bench.check_repair_ports(index, "after repair_update")
        await bench.check_registers(index, repair_registers(bench))
    for index, mem in memories(bench):
        bench.drive_functional(index, mem, 0)
    assert not errors, "\n".join(errors)

    # the exit of a run does not wait for repair_update
    await bench.configure(NODE_IDS[0], 1, mb.SOLID, False)
    await bench.run([NODE_IDS[0]])
    net.check()


@cocotb.test()
async def test_repair_reset_release(dut):
    """Reset of one node in the middle of a chain shift, the repair inputs in
    the first cycles after it, and the release window with requests that meet."""
    net, bench = await setup(dut, seed=211, watch_repair=True)
    rng = random.Random(211)
    index = 1
    node_id = NODE_IDS[index]
    clock = net.node_clock(index)
    responder = net.core_reset[index]
    chain = RepairChain(bench, index)
    empty = [mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)] * bench.num_mems
    for mem in range(bench.num_mems):
        bench.drive_functional(index, mem, 1, False, rng.randrange(bench.words))
    await write_staging(bench, index, [random_stage(rng, bench) for _ in range(bench.num_mems)])
    await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY)

    errors = []
    for number, wait in enumerate((0, 1)):
        # reset in mid-shift, with core_reset_ack held low through the release
        await FallingEdge(clock)
        start = net.edge[index] + 2
        shifting = cocotb.start_soon(drive_edges(bench, index, shift_plan(start, [1] * 12)))
        await net.cycles(4)
        responder.auto = False
        await FallingEdge(clock)
        assert_edge = net.edge[index] + 1
        net.drive_rst_n(node_id, 0)
        net.drive["repair_wait"].set(index, 1, wait)
        await shifting
        await net.cycles(6)
        await FallingEdge(clock)
        first_high = net.edge[index] + 1
        net.drive_rst_n(node_id, 1)

        # In the second edge with rst_n high a shift with a one and an update
        # are ignored. From the third the chain takes all but its bit 0.
        stages, bits = chain_load(rng, bench)
        plan = {first_high + 1: {"repair_shift": 1, "repair_si": 1, "repair_update": 1}}
        plan.update(shift_plan(first_high + 2, bits[1:]))
        await drive_edges(bench, index, plan)
        chain.take(bits[1:])
        reset_samples = [s for e, s in bench.repair_samples[index] if assert_edge + 2 <= e <= first_high + 1]
        assert reset_samples and all(s == empty for s in reset_samples), "the active stages did not clear in reset"
        await bench.check_registers(index, repair_registers(bench))

        # repair_update and a shift at one edge: the copy takes the stages before the shift
        await FallingEdge(clock)
        edge = net.edge[index] + 2
        before = bench.port_stages(index)
        staged = [bench.staging_stage(index, m) for m in range(bench.num_mems)]
        bit = rng.randrange(2)
        await drive_edges(bench, index, {edge: {"repair_shift": 1, "repair_si": bit, "repair_update": 1}})
        take_update(bench, index)
        chain.take([bit])
        errors += await copy_errors(bench, index, edge, before, staged)
        await bench.check_registers(index, repair_registers(bench))

        # repair_update at the commit edge of a repair write: the copy takes the stage before the write
        if bench.spare_rows:
            node = net.nodes[index]
            value = mb.repair_rows_word(fresh_stage(rng, bench, index, 0))
            words = sm.write_packet(net.node_params[0], node_id, mb.repair_rows_reg(0), value)
            before = bench.port_stages(index)
            staged = [bench.staging_stage(index, m) for m in range(bench.num_mems)]
            previous = (list(node.repair_rows), list(node.repair_cols))
            commit, sending = await queue_packet(net, index, words)
            await drive_edges(bench, index, {commit: {"repair_update": 1}})
            output = await sending
            status = output[-1][2]
            assert status & sm.STATUS_TAKEN and not status & sm.STATUS_REFUSED, f"status word 0x{status:x}"
            node.active_rows, node.active_cols = previous
            errors += await copy_errors(bench, index, commit, before, staged)
            await bench.check_registers(index, repair_registers(bench))

        # with repair_wait, an update before the acknowledge, then new bits
        if wait:
            await pulse_update(bench, index)
            take_update(bench, index)
            await chain.shift([rng.randrange(2) for _ in range(3)])
            await net.cycles(4)
            assert field_of(net.dut.core_reset_req, index, 1), "core_reset_req fell before core_reset_ack"

        # The acknowledge now, seen at edge Y. An update at Y is taken, one at Y + 1 is stray.
        await FallingEdge(clock)
        seen = net.edge[index] + 1 + SYNC_EDGES
        responder.set_ack(1)
        edge = seen + (1 - number)
        before = bench.port_stages(index)
        await drive_edges(bench, index, {edge: {"repair_update": 1}})
        responder.auto = True
        if edge == seen:
            take_update(bench, index)
        else:
            stray(bench, index)
        after = [bench.active_stage(index, m) for m in range(bench.num_mems)]
        errors += await copy_errors(bench, index, edge, before, after)
        await net.settle(node_id)
        assert bench.seen_edge(index, "core_reset_ack", first_high) == seen, "core_reset_ack seen at another edge"
        errors += release_errors(bench, index, seen, first_high)
        bench.check_repair_ports(index, "after the release")
        await bench.check_registers(index, repair_registers(bench))
        await net.write_ok(node_id, mb.REG_STATUS, mb.STATUS_REPAIR_STRAY)
    for mem in range(bench.num_mems):
        bench.drive_functional(index, mem, 0)
    assert not errors, "\n".join(errors)
    net.check()


# =============================================================================
# The repair_update window of an exit
# =============================================================================

@cocotb.test()
async def test_repair_stray_update(dut):
    net, bench = await setup(dut, seed=207, watch_repair=True)
    rng = random.Random(207)
    index = 2
    node_id = NODE_IDS[index]
    await write_staging(bench, index, [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)])
    active = bench.port_stages(index)
    since = net.edge[index]

    # while the core runs: ignored and flagged
    await pulse_update(bench, index)
    stray(bench, index)
    await net.cycles(4)
    ports_unchanged(bench, index, since, active, "after a stray repair_update")
    await bench.check_registers(index)
    await net.write_ok(node_id, mb.REG_STATUS, mb.STATUS_REPAIR_STRAY)
    await bench.check_registers(index)

    # during a run: the core is held by its clock, not in reset
    await bench.configure(node_id, 1, mb.SOLID, False)
    await bench.start(node_id)
    await wait_requests(bench, index, 0, 8)
    await pulse_update(bench, index)
    stray(bench, index)
    await bench.finish(index)
    ports_unchanged(bench, index, since, active, "after stray repair_update pulses")
    await bench.check_registers(index, repair_registers(bench))
    await net.write_ok(node_id, mb.REG_STATUS, mb.STATUS_REPAIR_STRAY)

    # in the entry of APPLY: flagged, and APPLY makes its own copy
    net.set_delays(node_id, quiesce=(20, 3))
    await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY, settle=False)
    await pulse_update(bench, index)
    assert not field_of(net.dut.core_reset_req, index, 1), "core_reset_req rose before the stray update"
    stray(bench, index)
    await net.settle(node_id)
    net.set_delays(node_id, quiesce=(3, 3))
    bench.check_repair_ports(index, "after APPLY")
    await bench.check_registers(index, repair_registers(bench))
    await net.write_ok(node_id, mb.REG_STATUS, mb.STATUS_REPAIR_STRAY)

    # in an exit before core_reset_ack: taken, not flagged
    await write_staging(bench, index, [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)])
    net.set_delays(node_id, reset=(40, 3))
    await bench.start(node_id)
    run = bench.runs[index]
    clock = net.node_clock(index)
    for _ in range(40000):
        await RisingEdge(clock)
        if field_of(dut.core_reset_req, index, 1) and field_of(dut.mbist_active, index, 1):
            break
    await net.cycles(4)
    assert not field_of(dut.core_reset_ack, index, 1), "core_reset_ack answered before the update"
    await pulse_update(bench, index)
    run.exit_update = True
    await bench.finish(index)
    net.set_delays(node_id, reset=(3, 3))
    await bench.check_registers(index, repair_registers(bench))
    net.check()


@cocotb.test()
async def test_repair_update_window(dut):
    """repair_update in an exit: stray at the edge at which core_reset_req
    rises, taken from the next edge up to the edge at which the collars
    return, and stray one edge later."""
    net, bench = await setup(dut, seed=210, watch_repair=True)
    rng = random.Random(210)
    index = 0
    node_id = NODE_IDS[index]
    clock = net.node_clock(index)
    responder = net.core_reset[index]
    await bench.configure(node_id, 1, mb.SOLID, False, [Element(False, (W0, R0))])

    rise = None
    errors = []
    for case in ("learn", "rise", "rise + 1", "held", "seen", "seen + 1"):
        await write_staging(bench, index, [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)])
        before = bench.port_stages(index)
        responder.auto = False
        await bench.start(node_id)
        run = bench.runs[index]

        # the exit starts at a fixed distance from the commit, so the first run measures it
        pulse = None
        if case.startswith("rise"):
            pulse = run.commit_edge + rise + (case == "rise + 1")
            plan = cocotb.start_soon(drive_edges(bench, index, {pulse: {"repair_update": 1}}))
        while not field_of(net.dut.core_reset_req, index, 1):
            await FallingEdge(clock)
        await net.cycles(6)
        if case == "held":
            pulse = await pulse_update(bench, index)
        elif pulse is not None:
            await plan

        # the acknowledge, seen at edge Y
        await FallingEdge(clock)
        seen = net.edge[index] + 1 + SYNC_EDGES
        responder.set_ack(1)
        if case.startswith("seen"):
            pulse = seen + (case == "seen + 1")
            await drive_edges(bench, index, {pulse: {"repair_update": 1}})
        responder.auto = True
        taken = case in ("rise + 1", "held", "seen")
        run.exit_update = taken
        await bench.finish(index)
        if case in ("rise", "seen + 1"):
            stray(bench, index)

        ports = net.ports[index]
        raised = next(e for e in range(run.commit_edge, ports.edges[-1]) if ports.reset_req[ports.at(e)])
        if case == "learn":
            rise = raised - run.commit_edge
        assert raised - run.commit_edge == rise, f"{case}: core_reset_req rose at another distance from the start"
        assert bench.seen_edge(index, "core_reset_ack", raised) == seen, f"{case}: core_reset_ack seen elsewhere"
        if pulse is not None:
            after = [bench.active_stage(index, m) for m in range(bench.num_mems)]
            found = await copy_errors(bench, index, pulse, before, after)
            errors += [f"{case} (core_reset_req rose at edge {raised}, collars due at {seen}): {e}" for e in found]
        cocotb.log.info("%s: core_reset_req rose at edge %d, repair_update at %s, collars due at %d", case,
                        raised, pulse, seen)
        await bench.check_registers(index, repair_registers(bench))
        await net.write_ok(node_id, mb.REG_STATUS, mb.STATUS_REPAIR_STRAY)
    assert not errors, "\n".join(errors)
    net.check()


# =============================================================================
# APPLY
# =============================================================================

@cocotb.test()
async def test_repair_apply(dut):
    net, bench = await setup(dut, seed=208, watch_repair=True)
    rng = random.Random(208)
    index = 0
    node_id = NODE_IDS[index]
    clock = net.node_clock(index)
    for mem in range(bench.num_mems):
        bench.drive_functional(index, mem, 1, False, rng.randrange(bench.words))

    # staging written while the core runs, then APPLY
    stages = [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)]
    await write_staging(bench, index, stages)
    before = bench.port_stages(index)
    since = net.edge[index]
    await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY)
    await RisingEdge(clock)
    bench.check_repair_ports(index, "after APPLY")

    # the ports changed at one edge while the core was held: after the node
    # saw quiesce_ack and before it saw core_reset_ack, with the clock stopped
    samples = bench.repair_samples[index]
    change = next(edge for (edge, stage), (_, previous) in zip(samples[1:], samples) if stage != previous)
    assert [s for e, s in samples if e < change][-1] == before
    entered = bench.seen_edge(index, "quiesce_ack", since)
    left = bench.seen_edge(index, "core_reset_ack", change)
    assert entered is not None and left is not None, "the handshakes of APPLY did not run"
    assert entered <= change < left, (f"node {node_id}: repair ports changed at edge {change}, the node held the"
                                      f" core from edge {entered} to edge {left}")
    ports = net.ports[index]
    pulses = [e for e in range(entered + 2, left + 1) if ports.core_clk[ports.at(e)]]
    assert not pulses, f"node {node_id}: core_clk pulsed at edges {pulses[:4]} while APPLY held the core"
    for mem in range(bench.num_mems):
        held = [r.edge for r in bench.requests[index][mem] if entered <= r.edge < left]
        assert not held, (f"node {node_id} memory {mem}: request at edge {held[0]} while held, from edge {entered}"
                          f" to edge {left}")
    await FallingEdge(clock)
    for mem in range(bench.num_mems):
        bench.drive_functional(index, mem, 0)
    cocotb.log.info("APPLY changed the repair ports at edge %d, core held from edge %d to %d", change, entered, left)
    await bench.check_registers(index, repair_registers(bench))
    net.check()


# =============================================================================
# Repair register refusals
# =============================================================================

@cocotb.test()
async def test_repair_register_refusals(dut):
    net, bench = await setup(dut, seed=209, watch_repair=True)
    node_id = NODE_IDS[0]
    if bench.spare_cols and bench.data_width < 64:
        # an enabled column past the data width is refused, a disabled one is taken
        value = (1 << 7) | bench.data_width
        taken, refused = await net.write(node_id, mb.repair_cols_reg(0), value)
        assert taken and refused, "enabled column index of DW was not refused"
        taken, refused = await net.write(node_id, mb.repair_cols_reg(0), bench.data_width)
        assert taken and not refused, "disabled column index of DW was refused"
        await bench.check_registers(0, repair_registers(bench))
    if bench.spare_cols:
        # index bits at and above CW read zero, at the register and at the ports
        top = bench.data_width - 1
        value = (1 << 7) | top | sum(0x3F << (8 * c) for c in range(1, bench.spare_cols))
        await net.write_ok(node_id, mb.repair_cols_reg(0), value)
        await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY)
        bench.check_repair_ports(0, "after APPLY of the highest column index")
    # address bits at and above AW and absent spares read zero
    taken, refused = await net.write(node_id, mb.repair_rows_reg(0), 0xFFFFFFFF)
    assert taken and not refused
    await bench.check_registers(0, repair_registers(bench))
    net.check()
