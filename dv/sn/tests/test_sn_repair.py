# =============================================================================
# test_sn_repair.py : redundancy analysis, repair stages and repair chain
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import sn_model as sm
from sn_env import NODE_IDS, NODES, field_of

import sn_mbist_model as mb
from test_sn_mbist import (check_release, describe, log_results, memories, random_fault, setup,
                           wait_requests)

SN_CONFIGS = {
    "*": ["default", "w8", "w32"],
    "test_repair_random_maps": ["default", "w8", "w32", "mem1k", "r0c0", "r0c1", "r0c2", "r1c0", "r1c1", "r2c0"],
    "test_repair_directed": ["default", "w8", "w32", "r0c0", "r0c1", "r0c2", "r1c0", "r1c1", "r2c0"],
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
        return mb.chain_length(bench.num_mems, bench.addr_width, bench.spare_rows, bench.spare_cols)

    def model_bits(self):
        bench = self.bench
        return mb.chain_bits([bench.staging_stage(self.index, m) for m in range(bench.num_mems)], bench.addr_width)

    def set_model_bits(self, bits):
        bench = self.bench
        node = self.net.nodes[self.index]
        for mem, stage in enumerate(mb.stages_from_chain(bits, bench.addr_width, bench.spare_rows,
                                                         bench.spare_cols)):
            node.repair_rows[mem] = mb.repair_rows_word(stage)
            node.repair_cols[mem] = mb.repair_cols_word(stage)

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


async def pulse_update(bench, index):
    drive = bench.net.drive["repair_update"]
    clock = bench.net.node_clock(index)
    await FallingEdge(clock)
    drive.set(index, 1, 1)
    await RisingEdge(clock)
    edge = bench.net.edge[index]
    await FallingEdge(clock)
    drive.set(index, 1, 0)
    return edge


def take_update(bench, index):
    """The node model copies every staging stage into its active stage."""
    node = bench.net.nodes[index]
    node.active_rows = list(node.repair_rows)
    node.active_cols = list(node.repair_cols)


def random_stage(rng, bench):
    rows = tuple((rng.randrange(2), rng.randrange(bench.words)) for _ in range(bench.spare_rows))
    cols = tuple((rng.randrange(2), rng.randrange(bench.data_width)) for _ in range(bench.spare_cols))
    return mb.RepairStage(rows, cols)


def repair_registers(bench):
    registers = []
    for mem in range(bench.num_mems):
        registers += [mb.repair_rows_reg(mem), mb.repair_cols_reg(mem)]
    return registers


def ports_unchanged(bench, index, since_edge, expected, what):
    for edge, stages in bench.repair_samples[index]:
        if edge >= since_edge:
            assert stages == expected, f"node {NODE_IDS[index]}: repair ports changed at edge {edge} {what}"


# =============================================================================
# Random fault maps
# =============================================================================

@cocotb.test()
async def test_repair_random_maps(dut):
    net, bench = await setup(dut, seed=201)
    rng = random.Random(201)
    runs = 2 if bench.addr_width >= 8 else 8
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
        for node_id in NODE_IDS:
            await bench.configure(node_id, (1 << bench.num_mems) - 1, rng.randrange(4), True)
        results = await bench.run(check=False)
        log_results(results)
        for index, node_id in enumerate(NODE_IDS):
            await bench.check_registers(index, repair_registers(bench))
            result = results[node_id]
            for mem in range(bench.num_mems):
                code = result.codes[mem]
                outcomes.add(code)
                test_pass = result.test_passes[mem]
                cells = mb.failing_cells(test_pass.fails)
                reference = mb.repair_reference(cells, bench.spare_rows, bench.spare_cols)
                faults = bench.faults[index][mem]
                if not mixed:
                    # March C- finds every stuck cell of the bare array
                    assert cells == {(f.addr, f.bit) for f in faults}, f"node {node_id} memory {mem}: cells {cells}"
                if not cells:
                    assert code == mb.GOOD
                elif reference is None:
                    assert code == mb.UNREPAIRABLE
                    assert result.stages[mem] == mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)
                else:
                    assert code in (mb.REPAIRED, mb.FAIL_AFTER_REPAIR)
                    assert result.stages[mem] == mb.RepairStage.from_repair(reference, bench.spare_rows,
                                                                            bench.spare_cols)
                    if not mixed:
                        assert code == mb.REPAIRED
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
# Abort in each pass
# =============================================================================

@cocotb.test()
async def test_repair_abort_each_pass(dut):
    net, bench = await setup(dut, seed=203)
    rng = random.Random(203)
    node_id = NODE_IDS[2]
    index = net.index(node_id)
    program = mb.decode_program(mb.MARCH_C_MINUS)
    per_pass = mb.operation_count(program, bench.addr_width)
    faults = [mb.stuck_at(6, 1, 1)]
    bench.set_faults(index, 0, faults)
    await bench.configure(node_id, 1, mb.SOLID, True)

    # a full run leaves a repair in both stages
    await bench.run([node_id])
    loaded = bench.active_stage(index, 0)
    assert loaded != mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)

    for point in ("test", "verify"):
        await bench.start(node_id)
        offset = 0 if point == "test" else per_pass
        await wait_requests(bench, index, 0, offset + rng.randrange(per_pass // 4, per_pass // 2))
        await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_ABORT, settle=False)
        result = await bench.finish(index)
        cocotb.log.info("abort in the %s pass: %s after %d requests", point, mb.CODE_NAMES[result.codes[0]],
                        len(bench.runs[index].engine[0]))
        assert result.aborted and result.codes[0] == mb.NOT_RUN
        if point == "test":
            # the pass started from the bare array, so both stages are clear
            assert result.stages[0] == mb.RepairStage.empty(bench.spare_rows, bench.spare_cols)
        else:
            assert result.stages[0] == loaded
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
    for mem in range(bench.num_mems):
        stage = random_stage(rng, bench)
        await net.write_ok(node_id, mb.repair_rows_reg(mem), mb.repair_rows_word(stage))
        await net.write_ok(node_id, mb.repair_cols_reg(mem), mb.repair_cols_word(stage))
    await bench.check_registers(index, repair_registers(bench))

    # shift the chain out and a new repair in, the old bits come out first
    old = chain.model_bits()
    assert len(old) == chain.length
    cocotb.log.info("chain of %d bits", chain.length)
    new_stages = [random_stage(rng, bench) for _ in range(bench.num_mems)]
    new = mb.chain_bits(new_stages, bench.addr_width)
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
    for mem in range(bench.num_mems):
        stage = random_stage(rng, bench)
        await net.write_ok(node_id, mb.repair_rows_reg(mem), mb.repair_rows_word(stage))
        await net.write_ok(node_id, mb.repair_cols_reg(mem), mb.repair_cols_word(stage))

    # repair_shift is ignored while a run is active
    await bench.configure(node_id, (1 << bench.num_mems) - 1, mb.SOLID, False)
    await bench.start(node_id)
    await wait_requests(bench, index, 0, 4)
    await chain.shift([rng.randrange(2) for _ in range(12)], ignored=True)
    await bench.finish(index)
    await bench.check_registers(index, repair_registers(bench))
    net.check()


# =============================================================================
# Power-up with repair_wait
# =============================================================================

@cocotb.test()
async def test_repair_power_up_wait(dut):
    net, bench = await setup(dut, seed=206, watch_repair=True, repair_wait=(1 << NODES) - 1, release=False)
    rng = random.Random(206)
    dut = net.dut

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
        for reg in repair_registers(bench):
            assert await net.read_ok(node_id, reg) == 0, f"node {node_id}: repair register 0x{reg:02x} after reset"

    # a fuse controller loads nodes 0 and 1 by the chain, node 2 by packets
    loaded = {}
    for index in range(NODES):
        stages = [random_stage(rng, bench) for _ in range(bench.num_mems)]
        loaded[index] = stages
        if index < 2:
            await RepairChain(bench, index).shift(mb.chain_bits(stages, bench.addr_width))
        else:
            for mem, stage in enumerate(stages):
                await net.write_ok(NODE_IDS[index], mb.repair_rows_reg(mem), mb.repair_rows_word(stage),
                                   settle=False)
                await net.write_ok(NODE_IDS[index], mb.repair_cols_reg(mem), mb.repair_cols_word(stage),
                                   settle=False)
        assert field_of(dut.core_reset_req, index, 1), "core_reset_req fell during the load"
        bench.check_repair_ports(index, "before repair_update")

    for index in range(NODES):
        edge = await pulse_update(bench, index)
        take_update(bench, index)
        await net.settle(NODE_IDS[index])
        ports = net.ports[index]
        released = next(k for k in range(ports.at(edge), len(ports.edges)) if not ports.reset_req[k])
        clocked = next(k for k in range(ports.at(edge) - 50, len(ports.edges)) if ports.core_clk[k])
        assert ports.edges[clocked] > edge, f"node {NODE_IDS[index]}: core_clk ran before repair_update"
        cocotb.log.info("node %d: repair_update at edge %d, core_reset_req fell at edge %d", NODE_IDS[index],
                        edge, ports.edges[released])
        bench.check_repair_ports(index, "after repair_update")
        await bench.check_registers(index, repair_registers(bench))

    # the exit of a run does not wait for repair_update
    await bench.configure(NODE_IDS[0], 1, mb.SOLID, False)
    await bench.run([NODE_IDS[0]])
    net.check()


# =============================================================================
# Stray repair_update
# =============================================================================

@cocotb.test()
async def test_repair_stray_update(dut):
    net, bench = await setup(dut, seed=207, watch_repair=True)
    rng = random.Random(207)
    index = 2
    node_id = NODE_IDS[index]
    for mem in range(bench.num_mems):
        stage = random_stage(rng, bench)
        await net.write_ok(node_id, mb.repair_rows_reg(mem), mb.repair_rows_word(stage))
        await net.write_ok(node_id, mb.repair_cols_reg(mem), mb.repair_cols_word(stage))
    active = bench.port_stages(index)
    since = net.edge[index]

    # while the core runs: ignored and flagged
    await pulse_update(bench, index)
    net.nodes[index].sticky |= sm.STATUS_REPAIR_STRAY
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
    net.nodes[index].sticky |= sm.STATUS_REPAIR_STRAY
    await bench.finish(index)
    await bench.check_registers(index)
    await net.write_ok(node_id, mb.REG_STATUS, mb.STATUS_REPAIR_STRAY)

    # in an exit before core_reset_ack: core_reset_req is high, the acknowledge not yet seen
    net.set_delays(node_id, reset=(40, 3))
    await bench.start(node_id)
    clock = net.node_clock(index)
    for _ in range(40000):
        await RisingEdge(clock)
        if field_of(dut.core_reset_req, index, 1) and field_of(dut.mbist_active, index, 1):
            break
    await net.cycles(4)
    assert not field_of(dut.core_reset_ack, index, 1), "core_reset_ack answered before the stray update"
    await pulse_update(bench, index)
    net.nodes[index].sticky |= sm.STATUS_REPAIR_STRAY
    await bench.finish(index)
    net.set_delays(node_id, reset=(3, 3))
    ports_unchanged(bench, index, since, active, "after stray repair_update pulses")
    await bench.check_registers(index)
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
    stages = []
    for mem in range(bench.num_mems):
        stage = random_stage(rng, bench)
        while stage == bench.active_stage(index, mem):
            stage = random_stage(rng, bench)
        stages.append(stage)
        await net.write_ok(node_id, mb.repair_rows_reg(mem), mb.repair_rows_word(stage))
        await net.write_ok(node_id, mb.repair_cols_reg(mem), mb.repair_cols_word(stage))
    before = bench.port_stages(index)
    await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY)
    await RisingEdge(clock)
    bench.check_repair_ports(index, "after APPLY")

    # the ports changed at one edge, no later than the gate closed, and the
    # clock stayed stopped and the collars held until the exit
    samples = bench.repair_samples[index]
    change = next(edge for (edge, stage), (_, previous) in zip(samples[1:], samples) if stage != previous)
    assert [s for e, s in samples if e < change][-1] == before
    ports = net.ports[index]
    at = ports.at(change)
    left = at
    while left > 0 and not ports.core_clk[left]:
        left -= 1
    right = at + 1
    while right < len(ports.edges) - 1 and not ports.core_clk[right]:
        right += 1
    assert right >= at + 4, (f"node {node_id}: repair ports changed at edge {change}, core_clk ran again at edge"
                             f" {ports.edges[right]}")
    assert ports.quiesce_req[at], f"node {node_id}: repair changed at edge {change} without the entry"
    acked = right
    while acked > at and ports.reset_ack[acked - 1]:
        acked -= 1
    for mem in range(bench.num_mems):
        held = [r.edge for r in bench.requests[index][mem] if change <= r.edge < ports.edges[acked] + 2]
        assert not held, (f"node {node_id} memory {mem}: functional request at edge {held[0]} while held,"
                          f" core_reset_ack first sampled high at edge {ports.edges[acked]}")
    await FallingEdge(clock)
    for mem in range(bench.num_mems):
        bench.drive_functional(index, mem, 0)
    cocotb.log.info("APPLY changed the repair ports at edge %d, last free pulse %d, clock ran again at %d", change,
                    ports.edges[left], ports.edges[right])
    await bench.check_registers(index, repair_registers(bench))
    net.check()


# =============================================================================
# Repair register refusals
# =============================================================================

@cocotb.test()
async def test_repair_register_refusals(dut):
    net, bench = await setup(dut, seed=209)
    node_id = NODE_IDS[0]
    if bench.spare_cols and bench.data_width < 64:
        # an enabled column past the data width is refused, a disabled one is taken
        value = (1 << 7) | bench.data_width
        taken, refused = await net.write(node_id, mb.repair_cols_reg(0), value)
        assert taken and refused, "enabled column index of DW was not refused"
        taken, refused = await net.write(node_id, mb.repair_cols_reg(0), bench.data_width)
        assert taken and not refused, "disabled column index of DW was refused"
    # address bits at and above AW and absent spares read zero
    taken, refused = await net.write(node_id, mb.repair_rows_reg(0), 0xFFFFFFFF)
    assert taken and not refused
    await bench.check_registers(0, repair_registers(bench))
    net.check()
