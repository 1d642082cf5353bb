# =============================================================================
# test_sn_mbist.py : memory BIST runs, results, aborts and refusals
# =============================================================================

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import sn_model as sm
from sn_env import NODE_IDS, NODES, SnNetwork, field_of

import sn_mbist_model as mb
from sn_mbist_model import Element

SN_CONFIGS = {
    "*": ["default", "w8", "w32"],
    "test_march_cycle_count": ["mem1k"],
}

R0 = (False, False)
R1 = (False, True)
W0 = (True, False)
W1 = (True, True)

# acknowledge inputs pass a two-flop synchronizer
SYNC_EDGES = 2

INPUTS = ("quiesce_ack", "core_reset_ack", "repair_update", "repair_shift", "rst_n")

RESULT_REGISTERS = (mb.REG_MBIST_RESULT, mb.REG_MBIST_FIRST, mb.REG_FIRST_BITS0, mb.REG_FIRST_BITS1,
                    mb.REG_MBIST_FAILS0, mb.REG_MBIST_FAILS1, mb.REG_STATUS)


# =============================================================================
# Memory side of the network
# =============================================================================

@dataclass(frozen=True)
class Request:
    edge: int
    write: bool
    addr: int
    data: int
    functional: bool


@dataclass
class Run:
    select: int
    background: int
    repair_en: bool
    elements: list
    commit_edge: int
    snapshots: list
    stages: list
    faults: list
    first_request: list
    staging: list = field(default_factory=list)
    exit_update: bool = False  # a repair_update was taken in the exit
    abort_edge: int = None
    result: object = None
    engine: list = field(default_factory=list)
    end_edge: int = None


class RunAgent:
    """Hook of one node model, called at the commit of BIST_START and ABORT."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index

    def start(self, node):
        self.bench.begin(self.index, node)

    def abort(self, node):
        run = self.bench.runs[self.index]
        if run is not None and run.abort_edge is None:
            run.abort_edge = node.now


class MbistBench:
    """Memories, fault tables, request monitor and the BIST side of the node models."""

    def __init__(self, net, watch_repair=False):
        self.net = net
        params = net.params
        self.addr_width = params["MEM_ADDR_WIDTH"]
        self.data_width = params["MEM_DATA_WIDTH"]
        self.read_latency = params["MEM_READ_LATENCY"]
        self.spare_rows = params["SPARE_ROWS"]
        self.spare_cols = params["SPARE_COLS"]
        self.num_mems = params["NUM_MEMS"]
        self.words = 1 << self.addr_width
        self.addr_mask = self.words - 1
        self.data_mask = (1 << self.data_width) - 1
        self.watch_repair = watch_repair
        self.handles = [[net.memory(node_id, m) for m in range(self.num_mems)] for node_id in NODE_IDS]
        self.faults = [[[] for _ in range(self.num_mems)] for _ in range(NODES)]
        self.requests = [[[] for _ in range(self.num_mems)] for _ in range(NODES)]
        self.active_level = [0] * NODES
        self.falls = [[] for _ in range(NODES)]
        self.repair_samples = [[] for _ in range(NODES)]
        self.inputs = [{} for _ in range(NODES)]
        self.runs = [None] * NODES
        for index, node in enumerate(net.nodes):
            node.mbist = RunAgent(self, index)
        clocks = {}
        for index in range(NODES):
            clock = net.node_clock(index)
            clocks.setdefault(clock._name, (clock, []))[1].append(index)
        for clock, indices in clocks.values():
            cocotb.start_soon(self._monitor(clock, indices))
            cocotb.start_soon(self._sample_inputs(clock, indices))

    # ------------------------------------------------------------------------
    # Monitor
    # ------------------------------------------------------------------------
    async def _monitor(self, clock, indices):
        """Every memory request and the mbist_active level, in the env's edges."""
        dut = self.net.dut
        mems = self.num_mems
        aw, dw = self.addr_width, self.data_width
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            batch = []
            enables = int(dut.mem_en.value)
            if enables:
                writes = int(dut.mem_we.value)
                addrs = int(dut.mem_addr.value)
                datas = int(dut.mem_wdata.value)
                func_en = int(dut.func_mem_en.value)
                func_we = int(dut.func_mem_we.value)
                func_addr = int(dut.func_mem_addr.value)
                func_data = int(dut.func_mem_wdata.value)
                for index in indices:
                    for mem in range(mems):
                        port = index * mems + mem
                        if not enables >> port & 1:
                            continue
                        write = bool(writes >> port & 1)
                        addr = (addrs >> (port * aw)) & self.addr_mask
                        data = (datas >> (port * dw)) & self.data_mask
                        functional = (bool(func_en >> port & 1) and write == bool(func_we >> port & 1)
                                      and addr == (func_addr >> (port * aw)) & self.addr_mask
                                      and (not write or data == (func_data >> (port * dw)) & self.data_mask))
                        batch.append((index, mem, write, addr, data if write else 0, functional))
            active = int(dut.mbist_active.value)
            stages = {index: self.port_stages(index) for index in indices} if self.watch_repair else None

            # the env numbers this edge by the falling edge
            await FallingEdge(clock)
            for index, mem, write, addr, data, functional in batch:
                self.requests[index][mem].append(Request(self.net.edge[index], write, addr, data, functional))
            for index in indices:
                level = active >> index & 1
                if self.active_level[index] and not level:
                    self.falls[index].append(self.net.edge[index])
                self.active_level[index] = level
                if stages is not None:
                    self.repair_samples[index].append((self.net.edge[index], stages[index]))

    async def _sample_inputs(self, clock, indices):
        """The asynchronous and repair inputs as the next rising edge samples
        them. Drivers write on either clock edge, so these are the values
        after the falling edge."""
        dut = self.net.dut
        while True:
            await FallingEdge(clock)
            await ReadOnly()
            levels = {name: int(getattr(dut, name).value) for name in INPUTS}
            for index in indices:
                self.inputs[index][self.net.edge[index] + 1] = {name: value >> index & 1
                                                               for name, value in levels.items()}

    # ------------------------------------------------------------------------
    # Memories and repair ports
    # ------------------------------------------------------------------------
    def set_faults(self, index, mem, faults):
        self.faults[index][mem] = list(faults)
        for name, value in mb.fault_fields(faults).items():
            getattr(self.handles[index][mem], name).value = value

    def clear_faults(self):
        for index in range(NODES):
            for mem in range(self.num_mems):
                self.set_faults(index, mem, [])

    def snapshot(self, index, mem):
        handle = self.handles[index][mem]
        array = [int(handle.array[word].value) for word in range(self.words)]
        rows = [int(handle.row_cells[r].value) for r in range(max(self.spare_rows, 1))]
        cols = [int(handle.col_cells[c].value) for c in range(max(self.spare_cols, 1))]
        return array, rows, cols

    def memory_model(self, snapshot, stage, faults):
        array, rows, cols = snapshot
        model = mb.MemoryModel(self.addr_width, self.data_width, self.spare_rows, self.spare_cols, faults,
                               array, rows, cols)
        model.stage = stage
        return model

    def stage_of(self, rows_word, cols_word):
        return mb.stage_from_words(rows_word, cols_word, self.addr_width, self.data_width, self.spare_rows,
                                   self.spare_cols)

    def sampled(self, index, name, edge):
        return self.inputs[index].get(edge, {}).get(name)

    def first_sampled_high(self, index, name, after):
        """First edge after a given one that samples an input high."""
        samples = self.inputs[index]
        for edge in range(after + 1, max(samples) + 1):
            if samples.get(edge, {}).get(name):
                return edge
        return None

    def seen_edge(self, index, name, after):
        """Edge at which the node sees an acknowledge that is first sampled
        high after a given edge: two synchronizer edges later."""
        first = self.first_sampled_high(index, name, after)
        return None if first is None else first + SYNC_EDGES

    def active_stage(self, index, mem):
        node = self.net.nodes[index]
        return self.stage_of(node.active_rows[mem], node.active_cols[mem])

    def staging_stage(self, index, mem):
        node = self.net.nodes[index]
        return self.stage_of(node.repair_rows[mem], node.repair_cols[mem])

    def port_stages(self, index):
        """Repair ports of one node, a RepairStage per memory."""
        dut = self.net.dut
        mems = max(self.num_mems, 1)
        rows_per = max(self.spare_rows, 1)
        cols_per = max(self.spare_cols, 1)
        row_en = field_of(dut.mem_row_en, index, mems * rows_per)
        row_addr = field_of(dut.mem_row_addr, index, mems * rows_per * self.addr_width)
        col_en = field_of(dut.mem_col_en, index, mems * cols_per)
        col_idx = field_of(dut.mem_col_idx, index, mems * cols_per * 6)
        stages = []
        for mem in range(self.num_mems):
            rows = tuple(((row_en >> (mem * rows_per + r)) & 1,
                          (row_addr >> ((mem * rows_per + r) * self.addr_width)) & self.addr_mask)
                         for r in range(self.spare_rows))
            cols = tuple(((col_en >> (mem * cols_per + c)) & 1, (col_idx >> ((mem * cols_per + c) * 6)) & 0x3F)
                         for c in range(self.spare_cols))
            stages.append(mb.RepairStage(rows, cols))
        return stages

    def check_repair_ports(self, index, what=""):
        seen = self.port_stages(index)
        for mem in range(self.num_mems):
            expected = self.active_stage(index, mem)
            assert seen[mem] == expected, (f"node {NODE_IDS[index]} memory {mem} repair ports {seen[mem]},"
                                           f" expected {expected} {what}")

    # ------------------------------------------------------------------------
    # Functional side
    # ------------------------------------------------------------------------
    def drive_functional(self, index, mem, enable, write=False, addr=0, data=0):
        drive = self.net.drive
        port = index * max(self.num_mems, 1) + mem
        drive["func_mem_en"].set(port, 1, int(enable))
        drive["func_mem_we"].set(port, 1, int(write))
        drive["func_mem_addr"].set(port, self.addr_width, addr)
        drive["func_mem_wdata"].set(port, self.data_width, data)

    def func_rdata(self, index, mem):
        port = index * max(self.num_mems, 1) + mem
        return field_of(self.net.dut.func_mem_rdata, port, self.data_width)

    def mem_rdata(self, index, mem):
        port = index * max(self.num_mems, 1) + mem
        return field_of(self.net.dut.mem_rdata, port, self.data_width)

    # ------------------------------------------------------------------------
    # Runs
    # ------------------------------------------------------------------------
    def begin(self, index, node):
        """BIST_START committed in the node model: clear the results, keep a snapshot."""
        node.phase = sm.BIST
        node.bist_active = True
        node.mbist_result = 0
        node.mbist_first = 0
        node.mbist_first_bits = [0, 0]
        node.mbist_fails = [0, 0]
        node.sticky &= ~sm.STATUS_BIST_DONE
        node.bist_pass = False
        node.bist_fail = False
        ctrl = node.mbist_ctrl
        mems = range(self.num_mems)
        self.runs[index] = Run(
            select=ctrl & 0xF,
            background=(ctrl >> mb.CTRL_BACKGROUND_LSB) & 0x3,
            repair_en=bool(ctrl & mb.CTRL_REPAIR_EN),
            elements=mb.decode_program(node.march),
            commit_edge=node.now,
            snapshots=[self.snapshot(index, m) for m in mems],
            stages=[self.active_stage(index, m) for m in mems],
            faults=[list(self.faults[index][m]) for m in mems],
            first_request=[len(self.requests[index][m]) for m in mems],
            staging=[self.staging_stage(index, m) for m in mems],
        )

    def cycle_budget(self, run):
        per_pass = mb.pass_cycle_limit(run.elements, self.addr_width) + 64
        return 2 * per_pass * bin(run.select).count("1") + 4000

    async def wait_end(self, index, run, max_cycles=None):
        """Edge at which mbist_active falls after the commit of the run."""
        clock = self.net.node_clock(index)
        max_cycles = max_cycles or self.cycle_budget(run)
        for _ in range(max_cycles):
            falls = [edge for edge in self.falls[index] if edge > run.commit_edge]
            if falls:
                return falls[0]
            await RisingEdge(clock)
        raise AssertionError(f"node {NODE_IDS[index]}: mbist_active never fell within {max_cycles} cycles")

    def engine_requests(self, index, run, expected_counts=None):
        """Requests of the run, functional ones before the first and after the last taken out."""
        engine = []
        for mem in range(self.num_mems):
            seen = self.requests[index][mem][run.first_request[mem]:]
            seen = [r for r in seen if r.edge <= run.end_edge]
            target = None if expected_counts is None else expected_counts[mem]
            while seen and seen[0].functional and (target is None or len(seen) > target):
                seen.pop(0)
            if target is None:
                # after an abort the engine is silent past the cycle after the commit
                while seen and seen[-1].functional and seen[-1].edge > run.abort_edge + 2:
                    seen.pop()
            else:
                while seen and seen[-1].functional and len(seen) > target:
                    seen.pop()
            engine.append(seen)
        return engine

    async def finish(self, index, max_cycles=None):
        """Waits for the end of the node's run, checks it and updates the node model."""
        net = self.net
        node_id = NODE_IDS[index]
        run = self.runs[index]
        assert run is not None, f"node {node_id}: no run was started"
        run.end_edge = await self.wait_end(index, run, max_cycles)
        await FallingEdge(net.node_clock(index))

        # Prediction from the snapshot and the requests the memories saw
        memories = [self.memory_model(run.snapshots[m], run.stages[m], run.faults[m]) for m in range(self.num_mems)]
        if run.abort_edge is None:
            result = mb.simulate_run(memories, run.select, run.background, run.repair_en, run.elements,
                                     staging=run.staging)
            run.engine = self.engine_requests(index, run, [len(result.requests(m)) for m in range(self.num_mems)])
        else:
            run.engine = self.engine_requests(index, run)
            limits = [len(requests) for requests in run.engine]
            try:
                result = mb.simulate_run(memories, run.select, run.background, run.repair_en, run.elements, limits,
                                         staging=run.staging)
            except ValueError as error:
                raise AssertionError(f"node {node_id}: aborted run does not fit the program: {error}") from None
        run.result = result
        self.check_requests(index, run)
        self.update_model(index, run)
        self.check_pins(index, run)
        return result

    def check_requests(self, index, run):
        """Order, data and spacing of every request against the model."""
        node_id = NODE_IDS[index]
        result = run.result
        for mem in range(self.num_mems):
            expected = result.requests(mem)
            seen = run.engine[mem]
            assert len(seen) == len(expected), (f"node {node_id} memory {mem}: {len(seen)} requests,"
                                                f" model {len(expected)}")
            for number, (request, op) in enumerate(zip(seen, expected)):
                if request.write != op.write or request.addr != op.addr or (op.write and request.data != op.data):
                    raise AssertionError(
                        f"node {node_id} memory {mem} request {number} at edge {request.edge}:"
                        f" {'write' if request.write else 'read'} 0x{request.addr:x} data 0x{request.data:x},"
                        f" model {'write' if op.write else 'read'} 0x{op.addr:x} data 0x{op.data:x}")

            # Back to back within an element, at most two idle cycles between elements
            passes = [result.test_passes[mem], result.verify_passes[mem]]
            start = 0
            for one_pass in passes:
                if one_pass is None:
                    continue
                ops = one_pass.requests
                edges = [r.edge for r in seen[start:start + len(ops)]]
                start += len(ops)
                for k in range(1, len(ops)):
                    gap = edges[k] - edges[k - 1]
                    limit = 1 if ops[k].element == ops[k - 1].element else 3
                    assert 1 <= gap <= limit, (f"node {node_id} memory {mem}: {gap - 1} idle cycles before request"
                                               f" {k} of a pass (element {ops[k].element})")
                if ops and one_pass.complete:
                    span = edges[-1] - edges[0] + 1
                    bound = mb.pass_cycle_limit(run.elements, self.addr_width)
                    assert span <= bound, f"node {node_id} memory {mem}: pass took {span} cycles, limit {bound}"

        # No request after the cycle that follows the ABORT commit
        if run.abort_edge is not None:
            for mem in range(self.num_mems):
                late = [r for r in run.engine[mem] if r.edge > run.abort_edge]
                assert not late, (f"node {node_id} memory {mem}: request at edge {late[0].edge},"
                                  f" ABORT committed at edge {run.abort_edge}")

    def update_model(self, index, run):
        node = self.net.nodes[index]
        result = run.result
        node.phase = sm.IDLE
        node.bist_active = False
        node.mbist_result = mb.mbist_result_word(result.codes)
        first, bits0, bits1 = mb.first_fail_words(result.first)
        node.mbist_first = first
        node.mbist_first_bits = [bits0, bits1]
        node.mbist_fails = list(mb.fails_words(result.fail_counts))
        node.bist_pass = result.passed
        node.bist_fail = result.failed
        node.sticky |= sm.STATUS_BIST_DONE
        for mem in range(self.num_mems):
            node.active_rows[mem] = mb.repair_rows_word(result.stages[mem])
            node.active_cols[mem] = mb.repair_cols_word(result.stages[mem])
            node.repair_rows[mem] = mb.repair_rows_word(result.staging[mem])
            node.repair_cols[mem] = mb.repair_cols_word(result.staging[mem])
        if run.exit_update:
            node.active_rows = list(node.repair_rows)
            node.active_cols = list(node.repair_cols)

    def check_pins(self, index, run):
        dut = self.net.dut
        node_id = NODE_IDS[index]
        result = run.result
        seen = (field_of(dut.mbist_active, index, 1), field_of(dut.mbist_pass, index, 1),
                field_of(dut.mbist_fail, index, 1))
        expected = (0, int(result.passed), int(result.failed))
        assert seen == expected, f"node {node_id}: mbist_active, pass, fail {seen}, expected {expected}"
        self.check_repair_ports(index, "after the run")

    async def check_registers(self, index, extra=()):
        """Reads the result registers; the scoreboard compares them with the node model."""
        net = self.net
        node = net.nodes[index]
        node_id = NODE_IDS[index]
        registers = list(RESULT_REGISTERS) + list(extra)
        if self.num_mems == 1:
            registers.remove(mb.REG_MBIST_FAILS1)
        expected = {reg: node.read_reg(reg) for reg in registers}
        cocotb.log.info("node %d expects %s", node_id,
                        ", ".join(f"0x{reg:02x}=0x{value:x}" for reg, (value, _, _) in expected.items()))
        for reg in registers:
            value = await net.read_ok(node_id, reg)
            want, _, dont_care = expected[reg]
            assert (value ^ want) & ~dont_care == 0, (f"node {node_id} register 0x{reg:02x}: 0x{value:x},"
                                                      f" model 0x{want:x}")

    # ------------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------------
    async def configure(self, node_id, select, background=mb.SOLID, repair_en=False, program=None):
        net = self.net
        node = net.node(node_id)
        ctrl = mb.mbist_ctrl_word(select, background, repair_en)
        if node.mbist_ctrl != ctrl & (0x70 | ((1 << self.num_mems) - 1)):
            await net.write_ok(node_id, mb.REG_MBIST_CTRL, ctrl)
        if program is not None:
            words = mb.encode_program(program) if isinstance(program[0], Element) else tuple(program)
            for k, word in enumerate(words):
                if node.march[k] != word:
                    await net.write_ok(node_id, mb.REG_MARCH0 + k, word)

    async def start(self, node_id=None):
        """BIST_START to one node, or broadcast to every node."""
        net = self.net
        if node_id is None:
            taken, refused = await net.broadcast_write(mb.REG_COMMAND, mb.CMD_BIST_START)
        else:
            taken, refused = await net.write(node_id, mb.REG_COMMAND, mb.CMD_BIST_START)
        assert taken and not refused, f"BIST_START to {node_id}: taken {taken} refused {refused}"

    async def run(self, node_ids=NODE_IDS, check=True):
        """Starts the nodes' runs together, waits for them and checks them."""
        if tuple(node_ids) == tuple(NODE_IDS):
            await self.start()
        else:
            for node_id in node_ids:
                await self.start(node_id)
        results = {}
        for node_id in node_ids:
            results[node_id] = await self.finish(self.net.index(node_id))
        if check:
            for node_id in node_ids:
                await self.check_registers(self.net.index(node_id))
        self.net.check()
        return results


# =============================================================================
# Faults
# =============================================================================

def random_fault(rng, bench, kind=None):
    """One fault of a kind, in the bare array unless the kind has no array cell."""
    words, width = bench.words, bench.data_width
    kind = rng.randrange(6) if kind is None else kind
    addr = rng.randrange(words)
    bit = rng.randrange(width)
    other = rng.choice([a for a in range(words) if a != addr])
    if kind == mb.STUCK:
        return mb.stuck_at(addr, bit, rng.randrange(2))
    if kind == mb.TRANSITION:
        return mb.transition(addr, bit, rng.randrange(2))
    if kind == mb.COUPLING_INVERT:
        return mb.coupling_invert((addr, bit), (other, rng.randrange(width)), rng.randrange(2))
    if kind == mb.COUPLING_FORCE:
        return mb.coupling_force((addr, bit), (other, rng.randrange(width)), rng.randrange(2), rng.randrange(2))
    if kind == mb.DECODER_ALSO:
        return mb.decoder_also(addr, other, rng.randrange(2))
    return mb.decoder_instead(addr, other)


def describe(faults):
    return "; ".join(str(f) for f in faults) or "no fault"


def memories(bench):
    return [(index, mem) for index in range(NODES) for mem in range(bench.num_mems)]


def repair_registers(bench):
    registers = []
    for mem in range(bench.num_mems):
        registers += [mb.repair_rows_reg(mem), mb.repair_cols_reg(mem)]
    return registers


async def setup(dut, seed, watch_repair=False, **kwargs):
    net = SnNetwork(dut, seed=seed)
    await net.start(**kwargs)
    bench = MbistBench(net, watch_repair=watch_repair)
    bench.clear_faults()
    return net, bench


def log_results(results):
    for node_id, result in results.items():
        cocotb.log.info("node %d: codes %s, fails %s, first %s", node_id,
                        [mb.CODE_NAMES[c] for c in result.codes], result.fail_counts, result.first)


# =============================================================================
# March C- and every fault kind
# =============================================================================

@cocotb.test()
async def test_march_c_minus_backgrounds(dut):
    net, bench = await setup(dut, seed=101)
    rng = random.Random(101)
    slots = memories(bench)
    kinds = list(range(6))
    codes_seen = set()
    for background in range(4):
        # every kind once per background, spread over the memories
        rng.shuffle(kinds)
        for position, (index, mem) in enumerate(slots):
            faults = []
            for kind in kinds[position::len(slots)]:
                faults.append(random_fault(rng, bench, kind))
            if background == 0 and position == 0:
                faults = []
            bench.set_faults(index, mem, faults)
            cocotb.log.info("background %d node %d memory %d: %s", background, NODE_IDS[index], mem,
                            describe(faults))
        for index in range(NODES):
            select = (1 << bench.num_mems) - 1 if background % 2 == 0 else rng.randrange(1, 1 << bench.num_mems)
            await bench.configure(NODE_IDS[index], select, background)
        results = await bench.run()
        log_results(results)
        for result in results.values():
            codes_seen.update(result.codes)
    assert {mb.GOOD, mb.FAIL} <= codes_seen, f"codes seen {codes_seen}, the runs did not cover good and failing"
    net.check()


@cocotb.test()
async def test_clean_memories_pass(dut):
    net, bench = await setup(dut, seed=102)
    for background in (mb.CHECKERBOARD, mb.COLUMN_STRIPE):
        for node_id in NODE_IDS:
            await bench.configure(node_id, (1 << bench.num_mems) - 1, background)
        results = await bench.run()
        for node_id, result in results.items():
            assert result.passed and all(c == mb.GOOD for c in result.codes), f"node {node_id}: {result.codes}"
            value = await net.read_ok(node_id, mb.REG_STATUS)
            assert value & (mb.STATUS_BIST_PASS | mb.STATUS_BIST_DONE) == mb.STATUS_BIST_PASS | mb.STATUS_BIST_DONE


# =============================================================================
# Custom programs
# =============================================================================

CUSTOM_PROGRAMS = [
    # four elements, a down element of six operations
    [Element(False, (W1,)), Element(True, (R1, W0, R0, W1, R1, W0)), Element(False, (R0, W1)),
     Element(True, (R1,))],
    # eight elements, the longest program
    [Element(True, (W0,)), Element(False, (R0, W1, R1)), Element(True, (R1, W0)), Element(False, (R0, R0)),
     Element(True, (W1, R1, W0, R0, W1, R1)), Element(False, (R1, W0)), Element(True, (R0,)),
     Element(False, (W1, R1))],
    # reads before any write, so the random initial contents decide
    [Element(False, (R0, W0)), Element(True, (R0, W1, R1))],
    # writes only
    [Element(True, (W1, W0))],
]


@cocotb.test()
async def test_custom_programs(dut):
    net, bench = await setup(dut, seed=103)
    rng = random.Random(103)
    slots = memories(bench)
    programs = CUSTOM_PROGRAMS + [random_program(rng) for _ in range(2)]
    for number, program in enumerate(programs):
        background = number % 4
        for index, mem in slots:
            count = rng.choice([0, 1, 1, 2])
            faults = [random_fault(rng, bench) for _ in range(count)]
            bench.set_faults(index, mem, faults)
            cocotb.log.info("program %d node %d memory %d: %s", number, NODE_IDS[index], mem, describe(faults))
        for index in range(NODES):
            await bench.configure(NODE_IDS[index], rng.randrange(1, 1 << bench.num_mems), background, False,
                                  program)
        for index in range(NODES):
            words = mb.encode_program(program)
            for k in range(mb.MARCH_WORDS):
                seen = await net.read_ok(NODE_IDS[index], mb.REG_MARCH0 + k)
                assert seen == words[k], f"MARCH{k} reads 0x{seen:x}, written 0x{words[k]:x}"
        results = await bench.run()
        log_results(results)


def random_program(rng):
    return [Element(bool(rng.randrange(2)),
                    tuple((bool(rng.randrange(2)), bool(rng.randrange(2))) for _ in range(rng.randint(1, 6))))
            for _ in range(rng.randint(1, 8))]


# =============================================================================
# Refusals around a run
# =============================================================================

@cocotb.test()
async def test_bist_refusals(dut):
    net, bench = await setup(dut, seed=104)
    node_id = NODE_IDS[1]
    index = net.index(node_id)
    all_mems = (1 << bench.num_mems) - 1

    # SELECT zero and an empty program refuse the start
    await bench.configure(node_id, 0)
    taken, refused = await net.write(node_id, mb.REG_COMMAND, mb.CMD_BIST_START)
    assert taken and refused, "BIST_START with SELECT zero was not refused"
    await bench.configure(node_id, all_mems, program=(0x200C0000, 0x00001002, 0, 0))
    taken, refused = await net.write(node_id, mb.REG_COMMAND, mb.CMD_BIST_START)
    assert taken and refused, "BIST_START with element 0 empty was not refused"

    # two command bits, and ABORT with nothing running
    for bits in (mb.CMD_BIST_START | mb.CMD_ABORT, mb.CMD_ABORT, 0):
        taken, refused = await net.write(node_id, mb.REG_COMMAND, bits)
        assert taken and refused, f"COMMAND 0x{bits:x} was not refused"

    # a count of 7 in an element
    taken, refused = await net.write(node_id, mb.REG_MARCH0 + 2, 0x70001002)
    assert taken and refused, "MARCH2 with a count of 7 was not refused"

    # while the run is active: slow entry so the first writes meet it
    await bench.configure(node_id, all_mems, mb.ROW_STRIPE, program=mb.MARCH_C_MINUS)
    net.set_delays(node_id, quiesce=(60, 3))
    await bench.start(node_id)
    status = await net.read_ok(node_id, mb.REG_STATUS)
    assert status & (mb.STATUS_BIST_ACTIVE | mb.STATUS_BUSY) == mb.STATUS_BIST_ACTIVE | mb.STATUS_BUSY, \
        f"STATUS 0x{status:x} in the entry of a run"
    refusals = [
        (mb.REG_MBIST_CTRL, mb.mbist_ctrl_word(1, mb.SOLID)),
        (mb.REG_MARCH0 + 1, 0x0000A009),
        (mb.REG_COMMAND, mb.CMD_BIST_START),
        (mb.REG_COMMAND, mb.CMD_APPLY),
        (mb.REG_REPAIR_ROWS0, 0x8001),
        (mb.REG_REPAIR_COLS0, 0x0081),
    ]
    if net.num_channels:
        refusals.append((sm.REG_SCAN_CTRL, sm.scan_ctrl_word(1, sm.MODE_UNLOAD, 2, 4, 0)))
    for reg, value in refusals:
        taken, refused = await net.write(node_id, reg, value)
        assert taken and refused, f"write of 0x{value:x} to 0x{reg:02x} during the run was not refused"
    assert field_of(dut.mbist_active, index, 1), "the run ended before the refusals were checked"
    await bench.finish(index)
    await bench.check_registers(index, [mb.REG_MBIST_CTRL, mb.REG_MARCH0 + 1, mb.REG_REPAIR_ROWS0])
    net.set_delays(node_id, quiesce=(3, 3))

    # BIST_START while the scan host is enabled
    if net.num_channels:
        params = net.node_params[index]
        words = -(-params.num_channels // params.bus_width)
        await net.write_ok(node_id, sm.REG_SCAN_CTRL, sm.scan_ctrl_word(1, sm.MODE_UNLOAD, 2, words, 0))
        taken, refused = await net.write(node_id, mb.REG_COMMAND, mb.CMD_BIST_START)
        assert taken and refused, "BIST_START with the scan host enabled was not refused"
        await net.write_ok(node_id, sm.REG_SCAN_CTRL, sm.scan_ctrl_word(0, sm.MODE_UNLOAD, 2, words, 0))
    net.check()


# =============================================================================
# Abort
# =============================================================================

async def wait_requests(bench, index, mem, count, max_cycles=20000):
    """Waits for count more requests that are not the functional ones."""
    clock = bench.net.node_clock(index)
    start = len(bench.requests[index][mem])
    for _ in range(max_cycles):
        if sum(1 for r in bench.requests[index][mem][start:] if not r.functional) >= count:
            return
        await RisingEdge(clock)
    raise AssertionError(f"node {NODE_IDS[index]} memory {mem}: {count} requests never came")


async def queue_packet(net, index, words):
    """Queues a packet with no idle words at a falling edge, with the tester
    idle. Returns the edge at which the node takes the packet's last word,
    and the task that sends it."""
    assert not net.async_node, "word timing through the bridge is not fixed"
    clock = net.node_clock(index)
    await FallingEdge(clock)
    while net.queue:
        await FallingEdge(clock)

    # the word popped after edge k reaches node i at edge k + 1 + i
    last = net.edge[index] + len(words) + 1 + index
    return last, cocotb.start_soon(net.send_stream(net.items(words)))


async def abort_near_entry(bench, index, offset):
    """BIST_START, then an ABORT that commits offset edges after the edge at
    which the node sees quiesce_ack, with the acknowledge driven here."""
    net = bench.net
    node_id = NODE_IDS[index]
    clock = net.node_clock(index)
    responder = net.quiesce[index]
    responder.auto = False
    await bench.start(node_id)
    run = bench.runs[index]

    words = sm.write_packet(net.node_params[0], node_id, mb.REG_COMMAND, mb.CMD_ABORT)
    commit, sending = await queue_packet(net, index, words)
    ack_from = commit - offset - SYNC_EDGES
    while net.edge[index] < ack_from - 1:
        await FallingEdge(clock)
    responder.set_ack(1)
    output = await sending
    responder.auto = True
    net.check()
    status = output[-1][2]
    assert status & sm.STATUS_TAKEN and not status & sm.STATUS_REFUSED, f"ABORT status word 0x{status:x}"
    assert run.abort_edge == commit, f"ABORT committed at edge {run.abort_edge}, the test aimed at edge {commit}"
    seen = bench.seen_edge(index, "quiesce_ack", run.commit_edge)
    assert seen == commit - offset, f"quiesce_ack seen at edge {seen}, the test aimed at edge {commit - offset}"
    return run


def check_abandoned(bench, index, run):
    """The entry gave up: no engine request, the collars passed every
    functional request, the clock never stopped and the core was never reset."""
    node_id = NODE_IDS[index]
    ports = bench.net.ports[index]
    assert not any(run.engine), f"node {node_id}: the engine issued requests after an abandoned entry"
    span = range(run.commit_edge, run.end_edge + 1)
    for mem in range(bench.num_mems):
        passed = {r.edge for r in bench.requests[index][mem] if r.functional and r.edge in span}
        missing = [edge for edge in span if edge not in passed]
        assert not missing, (f"node {node_id} memory {mem}: functional request not passed at edges {missing[:4]}"
                             f" of an abandoned entry")
    stopped = [edge for edge in span if not ports.core_clk[ports.at(edge)]]
    assert not stopped, f"node {node_id}: core_clk stopped at edges {stopped[:4]} in an abandoned entry"
    for name in ("reset_req", "scan_mode"):
        raised = [edge for edge in span if getattr(ports, name)[ports.at(edge)]]
        assert not raised, f"node {node_id}: {name} high at edges {raised[:4]} in an abandoned entry"
    assert any(ports.quiesce_req[ports.at(run.commit_edge):ports.at(run.end_edge)]), \
        f"node {node_id}: quiesce_req never rose"
    assert not ports.quiesce_req[ports.at(run.end_edge)], f"node {node_id}: quiesce_req still high at the end"


@cocotb.test()
async def test_bist_abort_points(dut):
    net, bench = await setup(dut, seed=105)
    rng = random.Random(105)
    node_id = NODE_IDS[0]
    index = net.index(node_id)
    all_mems = (1 << bench.num_mems) - 1
    program = mb.decode_program(mb.MARCH_C_MINUS)
    per_pass = mb.operation_count(program, bench.addr_width)

    # A staging repair apart from the active one, so that a touched stage shows
    for mem in range(bench.num_mems):
        stage = mb.RepairStage.from_repair(mb.Repair(tuple(range(bench.spare_rows)), ()), bench.spare_rows,
                                           bench.spare_cols)
        await net.write_ok(node_id, mb.repair_rows_reg(mem), mb.repair_rows_word(stage))
        await net.write_ok(node_id, mb.repair_cols_reg(mem), mb.repair_cols_word(stage))

    # ABORT long before quiesce_ack, at the edge it is seen, one edge before
    # and one edge after, then in the first and second memory
    points = ["entry", "seen - 1", "seen", "seen + 1", "first"] + (["second"] if bench.num_mems > 1 else [])
    for point in points:
        for mem in range(bench.num_mems):
            bench.set_faults(index, mem, [random_fault(rng, bench, mb.STUCK)])
        abandoned = point in ("entry", "seen - 1", "seen")
        await bench.configure(node_id, all_mems, rng.randrange(4), repair_en=abandoned)
        for mem in range(bench.num_mems):
            bench.drive_functional(index, mem, 1, False, rng.randrange(1, bench.words - 1))
        if point == "entry":
            net.set_delays(node_id, quiesce=(40, 3))
            await bench.start(node_id)
            await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_ABORT)
        elif point.startswith("seen"):
            await abort_near_entry(bench, index, {"seen - 1": -1, "seen": 0, "seen + 1": 1}[point])
        else:
            await bench.start(node_id)
            mem = 0 if point == "first" else 1
            await wait_requests(bench, index, mem, rng.randrange(per_pass // 4, per_pass // 2))
            await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_ABORT, settle=False)
        result = await bench.finish(index)
        net.set_delays(node_id, quiesce=(3, 3))
        for mem in range(bench.num_mems):
            bench.drive_functional(index, mem, 0)
        run = bench.runs[index]
        cocotb.log.info("abort at %s: codes %s, requests %s", point, [mb.CODE_NAMES[c] for c in result.codes],
                        [len(r) for r in run.engine])
        assert result.aborted, f"abort at {point}: the model saw a complete run"
        stopped = 1 if point == "second" else 0
        assert all(code == mb.NOT_RUN for code in result.codes[stopped:]), f"abort at {point}: {result.codes}"
        if abandoned:
            check_abandoned(bench, index, run)
        else:
            check_release(bench, index, run)
        await bench.check_registers(index, repair_registers(bench))

    # a full run afterwards
    await bench.configure(node_id, all_mems, mb.CHECKERBOARD)
    results = await bench.run([node_id])
    log_results(results)


# =============================================================================
# Holding the core until core_reset_ack
# =============================================================================

def exit_edges(bench, index, run):
    """Last engine request, or edge G, and the edge at which the node then
    sees core_reset_ack."""
    node_id = NODE_IDS[index]
    requests = [r.edge for requests in run.engine for r in requests]
    if requests:
        last = max(requests)
    else:
        last = bench.seen_edge(index, "quiesce_ack", run.commit_edge) + 1
    seen = bench.seen_edge(index, "core_reset_ack", last)
    assert seen is not None, f"node {node_id}: core_reset_ack never rose after edge {last}"
    return last, seen


def check_release(bench, index, run):
    """S4: from the last engine request the core clock stays stopped and the
    collars drive no request until the edge at which the node sees
    core_reset_ack. Returns the edge of the first free core_clk pulse."""
    net = bench.net
    node_id = NODE_IDS[index]
    ports = net.ports[index]
    last, seen = exit_edges(bench, index, run)
    pulses = [edge for edge in range(last + 1, ports.edges[-1] + 1) if ports.core_clk[ports.at(edge)]]
    assert pulses, f"node {node_id}: core_clk never ran after the run"
    assert pulses[0] > seen, (f"node {node_id}: core_clk pulsed at edge {pulses[0]}, the node sees core_reset_ack"
                              f" at edge {seen}")
    assert any(ports.reset_req[ports.at(last):ports.at(seen)]), \
        f"node {node_id}: core_reset_req never rose before the acknowledge"
    for mem in range(bench.num_mems):
        early = [r for r in bench.requests[index][mem] if last < r.edge < seen]
        assert not early, (f"node {node_id} memory {mem}: {'functional' if early[0].functional else 'engine'}"
                           f" request at edge {early[0].edge} while held, core_reset_ack seen at edge {seen}")
    return pulses[0]


def entry_errors(bench, index, run):
    """Entry timing: with X the edge at which the node sees quiesce_ack, the
    last functional request is driven after edge X - 1, the engine's first
    after edge X or later, and edge G = X + 1 carries the last free pulse."""
    ports = bench.net.ports[index]
    seen = bench.seen_edge(index, "quiesce_ack", run.commit_edge)
    if seen is None:
        return ["quiesce_ack never rose"]
    errors = []
    gate = seen + 1
    engine = sorted(r.edge for requests in run.engine for r in requests)
    if not engine:
        return ["the engine issued no request"]
    stopped = [edge for edge in range(run.commit_edge, gate + 1) if not ports.core_clk[ports.at(edge)]]
    if stopped:
        errors.append(f"core_clk stopped at edges {stopped[:4]}, edge G is {gate}")
    running = [edge for edge in range(gate + 1, engine[-1] + 1) if ports.core_clk[ports.at(edge)]]
    if running:
        errors.append(f"core_clk pulsed at edges {running[:4]} after edge G {gate}")
    if engine[0] < seen:
        errors.append(f"engine request at edge {engine[0]}, quiesce_ack seen at edge {seen}")
    for mem in range(bench.num_mems):
        functional = [r.edge for r in bench.requests[index][mem]
                      if run.commit_edge <= r.edge < engine[0] and r.functional]
        if functional[-1:] != [seen - 1]:
            errors.append(f"memory {mem}: last functional request at edge {functional[-1:]}, expected {seen - 1}")
    return [f"entry with quiesce_ack seen at edge {seen}: {error}" for error in errors]


def exit_errors(bench, index, run):
    """Exit timing: with Y the edge at which the node sees core_reset_ack,
    the first functional request is driven after edge Y, core_clk pulses
    from edge Y + 2 on and core_reset_req falls at edge Y + 3."""
    ports = bench.net.ports[index]
    last, seen = exit_edges(bench, index, run)
    errors = []
    pulses = [edge for edge in range(last + 1, seen + 5) if ports.core_clk[ports.at(edge)]]
    if pulses != [seen + 2, seen + 3, seen + 4]:
        errors.append(f"core_clk pulses at edges {pulses}, expected {[seen + 2, seen + 3, seen + 4]}")
    levels = [ports.reset_req[ports.at(edge)] for edge in (seen + 2, seen + 3)]
    if levels != [1, 0]:
        errors.append(f"core_reset_req after edges {seen + 2} and {seen + 3} is {levels}, expected [1, 0]")
    for mem in range(bench.num_mems):
        functional = [r.edge for r in bench.requests[index][mem] if r.edge > last and r.functional]
        if functional[:1] != [seen]:
            errors.append(f"memory {mem}: first functional request at edge {functional[:1]}, expected {seen}")
    return [f"exit with core_reset_ack seen at edge {seen}: {error}" for error in errors]


@cocotb.test()
async def test_bist_exit_holds_core(dut):
    net, bench = await setup(dut, seed=106)
    rng = random.Random(106)
    all_mems = (1 << bench.num_mems) - 1
    for node_id in NODE_IDS:
        await bench.configure(node_id, all_mems, mb.ROW_STRIPE)
    # slow reset acknowledge, so a clock run before it would show
    net.reset_delay = (20, 5)
    for exit_kind in ("end", "abort"):
        await bench.start()

        # functional reads at every memory from the first engine request on
        await wait_requests(bench, 0, 0, 1)
        for index, mem in memories(bench):
            bench.drive_functional(index, mem, 1, False, rng.randrange(1, bench.words - 1))
        if exit_kind == "abort":
            await wait_requests(bench, 2, bench.num_mems - 1, 5)
            await net.broadcast_write(mb.REG_COMMAND, mb.CMD_ABORT, settle=False)
        for index in range(NODES):
            await bench.finish(index)
            check_release(bench, index, bench.runs[index])
        for index, mem in memories(bench):
            bench.drive_functional(index, mem, 0)
        for index in range(NODES):
            await bench.check_registers(index)
    net.reset_delay = (3, 3)
    net.check()


@cocotb.test()
async def test_clock_and_collars_timing(dut):
    net, bench = await setup(dut, seed=110)
    rng = random.Random(110)
    all_mems = (1 << bench.num_mems) - 1
    program = [Element(False, (W0, R0)), Element(True, (R0,))]
    for node_id in NODE_IDS:
        await bench.configure(node_id, all_mems, mb.SOLID, program=program)
    for index, mem in memories(bench):
        bench.drive_functional(index, mem, 1, False, rng.randrange(1, bench.words - 1))

    # acknowledges after 0 to 9 cycles, so they meet the other events at every phase
    errors = []
    for number, exit_kind in enumerate(("end", "abort", "end", "abort", "end")):
        for index in range(NODES):
            net.set_delays(NODE_IDS[index], quiesce=(rng.randrange(10), 3), reset=(rng.randrange(10), 3))
        await bench.start()
        if exit_kind == "abort":
            for index in range(NODES):
                await wait_requests(bench, index, 0, 5)
            await net.broadcast_write(mb.REG_COMMAND, mb.CMD_ABORT, settle=False)
        for index in range(NODES):
            await bench.finish(index)
            run = bench.runs[index]
            check_release(bench, index, run)
            found = entry_errors(bench, index, run) + exit_errors(bench, index, run)
            errors += [f"run {number} ({exit_kind}) node {NODE_IDS[index]}: {error}" for error in found]
        await net.cycles(10)
    await FallingEdge(dut.clk)
    for index, mem in memories(bench):
        bench.drive_functional(index, mem, 0)
    net.reset_delay = (3, 3)
    net.quiesce_delay = (3, 3)
    assert not errors, "\n".join(errors)
    net.check()


@cocotb.test()
async def test_bist_reset_mid_run(dut):
    net, bench = await setup(dut, seed=107)
    rng = random.Random(107)
    all_mems = (1 << bench.num_mems) - 1
    program = mb.decode_program(mb.MARCH_C_MINUS)
    per_pass = mb.operation_count(program, bench.addr_width)
    for node_id in NODE_IDS:
        await bench.configure(node_id, all_mems, mb.CHECKERBOARD)
    victim = 1
    victim_id = NODE_IDS[victim]
    await bench.start()
    await wait_requests(bench, victim, bench.num_mems - 1, per_pass // 3)
    for index, mem in memories(bench):
        bench.drive_functional(index, mem, 1, False, rng.randrange(1, bench.words - 1))

    # reset of one node alone, the others keep running
    run = bench.runs[victim]
    await FallingEdge(dut.clk)
    assert_edge = net.edge[victim]
    net.drive_rst_n(victim_id, 0)
    await net.cycles(6)
    bench.runs[victim] = None
    net.drive_rst_n(victim_id, 1)

    # first cycle after the reset: the start is refused, the collars still hold.
    # The word queued now leaves the tester after the next edge and reaches
    # the node at the third edge that samples rst_n high.
    start_words = sm.write_packet(net.node_params[0], victim_id, mb.REG_COMMAND, mb.CMD_BIST_START)
    await FallingEdge(dut.clk)
    release_edge = net.edge[victim]
    output = await net.send_packet(start_words, [0] * len(start_words))
    status = output[-1]
    assert status & sm.STATUS_TAKEN and status & sm.STATUS_REFUSED, \
        f"BIST_START in the first cycle after reset: status word 0x{status:x}"
    await net.settle(victim_id)

    # the cut run stopped within the reset's two synchronizer edges, and the
    # core stayed held until core_reset_ack
    run.engine = [[r for r in bench.requests[victim][m][run.first_request[m]:] if r.edge <= assert_edge + 3]
                  for m in range(bench.num_mems)]
    pulse = check_release(bench, victim, run)
    assert pulse > release_edge + 2, f"node {victim_id}: core_clk at edge {pulse}, before the release"
    for mem in range(bench.num_mems):
        bench.drive_functional(victim, mem, 0)

    # the other nodes finish their runs untouched
    for index in (0, 2):
        await bench.finish(index)
        await bench.check_registers(index)
    for index, mem in memories(bench):
        bench.drive_functional(index, mem, 0)

    # the reset node reads its reset values and runs again
    await bench.check_registers(victim)
    bench.check_repair_ports(victim, "after the reset")
    await bench.configure(victim_id, all_mems, mb.SOLID)
    results = await bench.run([victim_id])
    log_results(results)


# =============================================================================
# Functional access through the collars
# =============================================================================

@cocotb.test()
async def test_functional_access(dut):
    net, bench = await setup(dut, seed=108)
    rng = random.Random(108)
    dut = net.dut
    slots = memories(bench)

    # a repair in place, and faults some of which it hides
    for index, mem in slots:
        faults = [random_fault(rng, bench, rng.choice([mb.STUCK, mb.TRANSITION, mb.COUPLING_INVERT]))
                  for _ in range(2)]
        bench.set_faults(index, mem, faults)
        node_id = NODE_IDS[index]
        stage = mb.RepairStage.from_repair(
            mb.Repair(tuple(sorted(rng.sample(range(bench.words), bench.spare_rows))),
                      tuple(sorted(rng.sample(range(bench.data_width), bench.spare_cols)))),
            bench.spare_rows, bench.spare_cols)
        await net.write_ok(node_id, mb.repair_rows_reg(mem), mb.repair_rows_word(stage))
        await net.write_ok(node_id, mb.repair_cols_reg(mem), mb.repair_cols_word(stage))
    for node_id in NODE_IDS:
        await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_APPLY)
    for index in range(NODES):
        node = net.nodes[index]
        assert node.phase == sm.IDLE
        bench.check_repair_ports(index, "after APPLY")

    # random traffic, read data checked in its cycle against the memory model
    models = {}
    for index, mem in slots:
        models[(index, mem)] = bench.memory_model(bench.snapshot(index, mem), bench.active_stage(index, mem),
                                                  bench.faults[index][mem])
    clock = dut.clk
    pending = []
    checked = 0
    for cycle in range(600):
        await FallingEdge(clock)
        requests = {}
        for index, mem in slots:
            enable = rng.random() < 0.7
            write = rng.random() < 0.4
            addr = rng.randrange(bench.words)
            data = rng.getrandbits(bench.data_width)
            bench.drive_functional(index, mem, enable, write, addr, data)
            requests[(index, mem)] = (enable, write, addr, data)
        await ReadOnly()
        for (index, mem), (enable, write, addr, data) in requests.items():
            port = index * bench.num_mems + mem
            seen = (field_of(dut.mem_en, port, 1), field_of(dut.mem_we, port, 1) if enable else 0,
                    field_of(dut.mem_addr, port, bench.addr_width) if enable else 0,
                    field_of(dut.mem_wdata, port, bench.data_width) if enable and write else 0)
            want = (int(enable), int(write) if enable else 0, addr if enable else 0, data if enable and write else 0)
            assert seen == want, f"node {NODE_IDS[index]} memory {mem}: collar passes {seen}, driven {want}"
            assert bench.func_rdata(index, mem) == bench.mem_rdata(index, mem), "func_mem_rdata differs from mem_rdata"
        await RisingEdge(clock)
        for (index, mem), (enable, write, addr, data) in requests.items():
            if enable and write:
                models[(index, mem)].write(addr, data)
            elif enable:
                pending.append((cycle + bench.read_latency - 1, index, mem, addr, models[(index, mem)].read(addr)))
        await ReadOnly()
        for item in [p for p in pending if p[0] == cycle]:
            _, index, mem, addr, expected = item
            seen = bench.func_rdata(index, mem)
            assert seen == expected, (f"node {NODE_IDS[index]} memory {mem} read 0x{addr:x}: 0x{seen:x},"
                                      f" model 0x{expected:x} ({describe(bench.faults[index][mem])})")
            checked += 1
        pending = [p for p in pending if p[0] > cycle]
    await FallingEdge(clock)
    for index, mem in slots:
        bench.drive_functional(index, mem, 0)
    cocotb.log.info("%d functional reads checked", checked)
    assert checked > 100
    net.check()


# =============================================================================
# March C- cycle count
# =============================================================================

@cocotb.test()
async def test_march_cycle_count(dut):
    net, bench = await setup(dut, seed=109)
    program = mb.decode_program(mb.MARCH_C_MINUS)
    figure = mb.pass_cycle_limit(program, bench.addr_width)
    for node_id in NODE_IDS:
        await bench.configure(node_id, 1, mb.CHECKERBOARD)
    results = await bench.run()
    for index in range(NODES):
        requests = bench.runs[index].engine[0]
        span = requests[-1].edge - requests[0].edge + 1
        cocotb.log.info("node %d: March C- on %d words took %d cycles from first to last request"
                        " (%d requests, datasheet figure %d)", NODE_IDS[index], bench.words, span, len(requests),
                        figure)
        assert len(requests) == 10 * bench.words
        assert span <= figure, f"node {NODE_IDS[index]}: {span} cycles, figure {figure}"
        assert results[NODE_IDS[index]].codes[0] == mb.GOOD
    net.check()
