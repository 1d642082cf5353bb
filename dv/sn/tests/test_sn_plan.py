# =============================================================================
# test_sn_plan.py : late aborts, APPLY updates, cut packets and resets
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

import sn_model as sm
from sn_env import NODE_IDS, SnNetwork, field_of

import sn_mbist_model as mb
from sn_mbist_model import Element
from test_sn_mbist import (R0, R1, W0, W1, check_release, describe, log_results, queue_packet, random_fault,
                           repair_registers, setup, wait_requests)
from test_sn_bridge import (FASTER_IN, HEAD, MARKER_REG, MIDDLE, TAIL, Packets, Plan, check_inputs, check_outputs,
                            check_write_commits, fresh_value, quiet_point, run_plan, tail_packets)
from test_sn_bridge import setup as bridge_setup
from test_sn_repair import RepairChain, copy_errors, drive_edges, fresh_stage, stray, take_update, write_staging

SN_CONFIGS = {
    "*": ["default"],
    "test_abort_in_bist_exit": ["default", "w8"],
    "test_update_during_apply": ["default", "w8"],
    "test_bridge_reset_under_bist": ["async"],
    "test_cut_by_overflow_every_word": ["async"],
    "test_bridge_reset_in_scan_stream": ["async"],
    "test_absent_spare_ports_zero": ["r0c0", "r0c1", "r1c0", "r2c0"],
}

# acknowledge delays, in cycles, that leave room for a packet in every exit phase
SLOW_ACK = 16


# =============================================================================
# Shared steps
# =============================================================================

async def wait_until(net, index, condition, what, max_cycles=40000):
    """Falling edges of the node's clock until condition() holds."""
    clock = net.node_clock(index)
    for _ in range(max_cycles):
        await FallingEdge(clock)
        if condition():
            return net.edge[index]
    raise AssertionError(f"node {NODE_IDS[index]}: {what} never came within {max_cycles} cycles")


def port(net, name, index):
    return field_of(getattr(net.dut, name), index, 1)


def engine_edges(bench, index, run):
    return [r.edge for mem in range(bench.num_mems)
            for r in bench.requests[index][mem][run.first_request[mem]:] if not r.functional]


def full_run(bench, run):
    """The run's outcome without any ABORT, from the memory snapshots taken at its start."""
    memories = [bench.memory_model(run.snapshots[m], run.stages[m], run.faults[m]) for m in range(bench.num_mems)]
    return mb.simulate_run(memories, run.select, run.background, run.repair_en, run.elements, staging=run.staging)


# =============================================================================
# ABORT during the exit of a finished run
# =============================================================================

EXIT_PHASES = {
    # queued when this happens, the ABORT commits in the phase named
    "reset request": lambda net, i: port(net, "core_reset_req", i),
    "exit start": None,
    "reset release": lambda net, i: not port(net, "core_reset_req", i) and port(net, "core_reset_ack", i),
    "quiesce release": lambda net, i: not port(net, "quiesce_req", i),
}


def reset_rise(net, index, after):
    """Edge after which core_reset_req is high for the first time after an edge."""
    ports = net.ports[index]
    return next(edge for edge in range(after + 1, ports.edges[-1] + 1)
                if ports.reset_req[ports.at(edge)] and not ports.reset_req[ports.at(edge - 1)])


def phase_at(net, index, edge):
    """Exit phase of the node after an edge, from its port samples."""
    ports = net.ports[index]
    at = ports.at(edge)
    if ports.reset_req[at]:
        return "reset request"
    if ports.quiesce_req[at]:
        return "reset release"
    return "quiesce release"


def outcome_cases(bench):
    """(name, faults of the last memory, REPAIR_EN, expected code)."""
    last_addr, last_bit = bench.words - 1, bench.data_width - 1
    sr, sc = bench.spare_rows, bench.spare_cols
    cases = [("clean", [], False, mb.GOOD),
             ("failing", [mb.stuck_at(last_addr, last_bit, 1)], False, mb.FAIL)]
    if sr + sc:
        cases.append(("repaired", [mb.stuck_at(3, 1, 0)], True, mb.REPAIRED))
    cases.append(("unrepairable", [mb.stuck_at(a, (3 * a + 1) % bench.data_width, a % 2) for a in range(sr + sc + 1)],
                  True, mb.UNREPAIRABLE))
    return cases


@cocotb.test()
async def test_abort_in_bist_exit(dut):
    """An ABORT that commits while a finished run exits is taken and stops nothing."""
    net, bench = await setup(dut, seed=401, watch_repair=True)
    rng = random.Random(401)
    index = 0
    node_id = NODE_IDS[index]
    all_mems = (1 << bench.num_mems) - 1
    last = bench.num_mems - 1
    net.set_delays(node_id, quiesce=(3, SLOW_ACK), reset=(SLOW_ACK, SLOW_ACK))
    params = net.node_params[index]
    abort_words = sm.write_packet(params, node_id, mb.REG_COMMAND, mb.CMD_ABORT)

    errors = []
    for name, faults, repair_en, code in outcome_cases(bench):
        background = rng.randrange(4)
        exit_offset = None
        for phase, condition in EXIT_PHASES.items():
            label = f"{name} run, ABORT in the {phase} phase"
            bench.clear_faults()
            bench.set_faults(index, last, faults)
            bench.set_faults(index, 0, [] if last else faults)

            # a staging repair apart from the active one, so that any touched stage shows
            if bench.spare_rows + bench.spare_cols:
                await write_staging(bench, index, [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)])
            await bench.configure(node_id, all_mems, background, repair_en, mb.MARCH_C_MINUS)
            await bench.start(node_id)
            run = bench.runs[index]
            expected = full_run(bench, run)
            assert expected.codes[last] == code, f"{label}: the case gives {mb.CODE_NAMES[expected.codes[last]]}"

            # The run ends, the exit starts, and the ABORT goes out in the
            # chosen phase. The first run of a case gives the edge at which
            # core_reset_req rises, and the next one aims the commit at it.
            if phase == "exit start":
                target = run.commit_edge + exit_offset
                lead = len(abort_words) + 1 + index
                while net.edge[index] < target - lead - 1:
                    await FallingEdge(net.node_clock(index))
            else:
                await wait_until(net, index, lambda: port(net, "core_reset_req", index), "the exit")
                if phase != "reset request":
                    await wait_until(net, index, lambda c=condition: c(net, index), f"the {phase} phase")
            commit, sending = await queue_packet(net, index, abort_words)
            output = await sending
            net.check()
            status = output[-1][2]
            assert status & sm.STATUS_TAKEN and not status & sm.STATUS_REFUSED, \
                f"{label}: ABORT status word 0x{status:x}, taken expected"
            assert run.abort_edge == commit, f"{label}: the model took the ABORT at edge {run.abort_edge}"

            result = await bench.finish(index)
            requests = engine_edges(bench, index, run)
            seen_phase = phase_at(net, index, commit)
            cocotb.log.info("%s: last request at edge %d, ABORT at edge %d (%s), mbist_active fell at edge %d,"
                            " codes %s", label, max(requests), commit, seen_phase, run.end_edge,
                            [mb.CODE_NAMES[c] for c in result.codes])
            assert max(requests) < commit < run.end_edge, (
                f"{label}: ABORT at edge {commit} is not between the last request at edge {max(requests)} and"
                f" the fall of mbist_active at edge {run.end_edge}")
            rise = reset_rise(net, index, run.commit_edge)
            if phase == "reset request":
                exit_offset = rise - run.commit_edge
            if phase == "exit start":
                assert commit == rise, f"{label}: ABORT at edge {commit}, core_reset_req rose after edge {rise}"
            else:
                assert seen_phase == phase, f"{label}: the ABORT committed in the {seen_phase} phase"

            # every result as without the ABORT
            if result.aborted:
                errors.append(f"{label}: the run counts as aborted")
            for what in ("codes", "fail_counts", "first", "stages", "staging", "passed", "failed"):
                if getattr(result, what) != getattr(expected, what):
                    errors.append(f"{label}: {what} {getattr(result, what)}, without ABORT {getattr(expected, what)}")
            check_release(bench, index, run)
            status = await net.read_ok(node_id, mb.REG_STATUS)
            verdict = mb.STATUS_BIST_PASS if code in (mb.GOOD, mb.REPAIRED) else mb.STATUS_BIST_FAIL
            wanted = mb.STATUS_BIST_DONE | verdict
            if status & (mb.STATUS_BIST_DONE | mb.STATUS_BIST_PASS | mb.STATUS_BIST_FAIL) != wanted:
                errors.append(f"{label}: STATUS 0x{status:x}, BIST_DONE and "
                              f"{'BIST_PASS' if verdict == mb.STATUS_BIST_PASS else 'BIST_FAIL'} expected")
            await bench.check_registers(index, repair_registers(bench))
    net.set_delays(node_id, quiesce=(3, 3), reset=(3, 3))
    assert not errors, "\n".join(errors)
    net.check()


# =============================================================================
# repair_update during APPLY
# =============================================================================

class ApplyTiming:
    """Edges of one APPLY, relative to its commit edge C: the node sees
    quiesce_ack at X, the repair ports change at K, core_reset_req rises
    after R and the node sees core_reset_ack at Y."""

    def __init__(self, bench, index, commit, since):
        net = bench.net
        ports = net.ports[index]
        samples = [(edge, stages) for edge, stages in bench.repair_samples[index] if edge >= since]
        self.seen_quiesce = bench.seen_edge(index, "quiesce_ack", commit) - commit
        changes = [edge for (edge, stages), (_, previous) in zip(samples[1:], samples)
                   if stages != previous and edge >= commit + self.seen_quiesce]
        self.copy = changes[0] - commit if changes else None
        rise = next(edge for edge in range(commit, ports.edges[-1] + 1) if ports.reset_req[ports.at(edge)])
        self.reset_rise = rise - commit
        self.seen_reset = bench.seen_edge(index, "core_reset_ack", rise) - commit

    def key(self):
        return (self.seen_quiesce, self.copy, self.reset_rise, self.seen_reset)

    def __str__(self):
        return (f"quiesce_ack seen at C+{self.seen_quiesce}, copy at C+{self.copy}, core_reset_req up after"
                f" C+{self.reset_rise}, core_reset_ack seen at C+{self.seen_reset}")


def late_stages(rng, bench, index, staged):
    """Stages that differ from the staged ones in memory 0's first register."""
    for _ in range(100):
        late = [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)]
        if bench.spare_rows and mb.repair_rows_word(late[0]) != mb.repair_rows_word(staged[0]):
            return late
        if not bench.spare_rows and mb.repair_cols_word(late[0]) != mb.repair_cols_word(staged[0]):
            return late
    raise AssertionError("no staging repair apart from the staged one")


async def apply_once(bench, index, rng, update=None, late_write=None):
    """APPLY of a fresh staging repair, with an optional repair_update at
    C+update and a staging write of memory 0 that commits at C+late_write.
    Returns the staged stages, the staging stages after the write, the
    commit edge and the first edge of the APPLY's port samples."""
    net = bench.net
    node_id = NODE_IDS[index]
    params = net.node_params[index]
    staged = [fresh_stage(rng, bench, index, m) for m in range(bench.num_mems)]
    await write_staging(bench, index, staged)
    late = late_stages(rng, bench, index, staged)
    since = net.edge[index]

    commit, applying = await queue_packet(net, index, sm.write_packet(params, node_id, mb.REG_COMMAND, mb.CMD_APPLY))
    driving = None
    if update is not None:
        driving = cocotb.start_soon(drive_edges(bench, index, {commit + update: {"repair_update": 1}}))
    if late_write is not None:
        if bench.spare_rows:
            reg, value = mb.repair_rows_reg(0), mb.repair_rows_word(late[0])
        else:
            reg, value = mb.repair_cols_reg(0), mb.repair_cols_word(late[0])
        words = sm.write_packet(params, node_id, reg, value)
        target = commit + late_write
        lead = len(words) + 1 + index
        while net.edge[index] < target - lead - 1:
            await FallingEdge(net.node_clock(index))
        written, sending = await queue_packet(net, index, words)
        assert written == target, f"staging write aimed at edge {target}, queued for edge {written}"
        output = await sending
        status = output[-1][2]
        assert status & sm.STATUS_TAKEN and not status & sm.STATUS_REFUSED, \
            f"staging write during APPLY answered 0x{status:x}"
    await applying
    if driving is not None:
        await driving
    await net.settle(node_id)
    net.check()
    after = [bench.staging_stage(index, m) for m in range(bench.num_mems)]
    return staged, after, commit, since


@cocotb.test()
async def test_update_during_apply(dut):
    """repair_update at every edge of an APPLY: ignored and flagged in the
    entry and copy, taken from the edge after core_reset_req rises up to
    the edge at which the collars return, flagged again after it."""
    net, bench = await setup(dut, seed=402, watch_repair=True)
    rng = random.Random(402)
    index = 0
    node_id = NODE_IDS[index]
    assert bench.spare_rows + bench.spare_cols, "the configuration has no repair to apply"
    net.set_delays(node_id, quiesce=(SLOW_ACK, 3), reset=(SLOW_ACK, 3))

    # one APPLY without an update gives the timing, which the responders keep fixed
    staged, _, commit, since = await apply_once(bench, index, rng)
    timing = ApplyTiming(bench, index, commit, since)
    cocotb.log.info("APPLY timing: %s", timing)
    assert timing.copy is not None, "APPLY never changed the repair ports"
    assert timing.seen_quiesce <= timing.copy <= timing.reset_rise, f"APPLY copied outside its hold: {timing}"
    bench.check_repair_ports(index, "after APPLY")
    await bench.check_registers(index, repair_registers(bench))

    errors = []
    window = range(timing.reset_rise + 1, timing.seen_reset + 1)
    late_write = timing.copy + 1
    for update in range(1, timing.seen_reset + 3):
        # a staging write after the copy makes a taken update visible at the ports
        write = late_write if late_write != update else None
        before = bench.port_stages(index)
        staged, after_write, commit, since = await apply_once(bench, index, rng, update, write)
        trial = ApplyTiming(bench, index, commit, since)
        label = f"repair_update at C+{update} ({trial})"
        if trial.key() != timing.key():
            errors.append(f"{label}: the APPLY timing moved from {timing}")
        taken = update in window
        if taken:
            take_update(bench, index)
        else:
            stray(bench, index)

        # Repair ports keep the old repair until the copy and show the staged
        # one after it. A taken update then shows the staging stage.
        samples = dict(bench.repair_samples[index])
        copy_edge = commit + timing.copy
        early = [edge for edge in range(commit, copy_edge) if samples.get(edge) != before]
        if early:
            errors.append(f"{label}: repair ports changed at edge {early[0]}, before APPLY's copy at {copy_edge}")
        if samples.get(copy_edge) != staged:
            errors.append(f"{label}: repair ports after the copy at edge {copy_edge} are {samples.get(copy_edge)},"
                          f" staged {staged}")
        if update > timing.copy:
            after = after_write if taken else staged
            errors += [f"{label}: {e}" for e in await copy_errors(bench, index, commit + update, staged, after)]
        bench.check_repair_ports(index, "after APPLY")
        status = await net.read_ok(node_id, mb.REG_STATUS)
        flagged = bool(status & mb.STATUS_REPAIR_STRAY)
        cocotb.log.info("%s: %s, REPAIR_STRAY %d", label, "taken" if taken else "ignored", flagged)
        if flagged == taken:
            errors.append(f"{label}: REPAIR_STRAY {int(flagged)}, the update should be"
                          f" {'taken' if taken else 'ignored and flagged'}")
        await bench.check_registers(index, repair_registers(bench))
        await net.write_ok(node_id, mb.REG_STATUS, mb.STATUS_REPAIR_STRAY)
    net.set_delays(node_id, quiesce=(3, 3), reset=(3, 3))
    assert not errors, "\n".join(errors)
    net.check()


# =============================================================================
# SCAN packet cut by an upstream reset (S1)
# =============================================================================

def words_left(net, index, since_edge):
    """Words of the first packet that left a node after an edge."""
    packets = []
    for edge, sop, data in net.words_out[index]:
        if edge <= since_edge:
            continue
        if sop or not packets:
            packets.append([])
        packets[-1].append(data)
    return len(packets[0]) if packets else 0


@cocotb.test()
async def test_scan_cut_by_upstream_reset(dut):
    """rst_n of the middle node cuts a SCAN packet at each word: the head
    shifts once, the tail neither shifts nor counts."""
    net = SnNetwork(dut, seed=403)
    await net.start()
    rng = random.Random(403)
    channels = net.num_channels
    width = net.width
    head, middle, tail = NODE_IDS
    packet_words = -(-channels // width) + 2
    header = net.node_params[0].header_words
    length = header + packet_words

    # the tail's slice in the last payload word, the head's in the first
    offsets = {head: 0, tail: packet_words * width - channels}
    for node_id, offset in offsets.items():
        await net.write_ok(node_id, sm.REG_SCAN_CTRL, sm.scan_ctrl_word(1, sm.MODE_UNLOAD, 2, packet_words, offset))
    counts = {node_id: 0 for node_id in offsets}
    cuts = set()
    for delay in range(length + 4):
        pulses = {node_id: sum(net.ports[net.index(node_id)].core_clk) for node_id in offsets}
        start = net.ports[1].edges[-1]
        words = net.scan_words(rng.getrandbits(packet_words * width), capture=bool(delay % 2))
        stream = cocotb.start_soon(net.send_stream(net.items(words) + [(0, 0, 0)] * 12))
        await net.cycles(delay)

        # held until the rest of the packet has reached the middle node
        await net.cycles(1)
        net.drive_rst_n(middle, 0)
        await net.cycles(length + 2)
        net.drive_rst_n(middle, 1)
        await stream
        await net.settle_all()
        net.check()

        passed = words_left(net, 1, start)
        cuts.add(passed)
        label = f"delay {delay}: {passed} of {length} words passed node {middle}"
        counts[head] += 1
        counts[tail] += int(passed == length)
        for node_id in offsets:
            seen = await net.read_ok(node_id, sm.REG_SCAN_PACKETS)
            assert seen == counts[node_id], f"{label}: node {node_id} SCAN_PACKETS {seen}, expected {counts[node_id]}"
            status = await net.read_ok(node_id, sm.REG_STATUS)
            assert status & sm.STATUS_SCAN_READY and not status & (sm.STATUS_OVERRUN | sm.STATUS_SCAN_FAIL), \
                f"{label}: node {node_id} STATUS 0x{status:x}"
        shifted = sum(net.ports[2].core_clk) - pulses[tail]
        expected = (3 if delay % 2 else 1) if passed == length else 0
        assert shifted == expected, f"{label}: {shifted} core_clk pulses at node {tail}, {expected} expected"
        shifted = sum(net.ports[0].core_clk) - pulses[head]
        assert shifted == (3 if delay % 2 else 1), f"{label}: {shifted} core_clk pulses at node {head}"
        assert await net.read_ok(middle, sm.REG_SCAN_CTRL) == sm.SCAN_CTRL_RESET, f"{label}: middle SCAN_CTRL"
    cocotb.log.info("words past node %d per trial: %s", middle, sorted(cuts))
    assert set(range(1, length)) <= cuts and length in cuts, f"the sweep missed a cut position: {sorted(cuts)}"
    for node_id in offsets:
        await net.write_ok(node_id, sm.REG_SCAN_CTRL, 0)
    net.check()


# =============================================================================
# ABORT of a custom program on faulty memories
# =============================================================================

CUSTOM_PROGRAM = [Element(False, (W1,)), Element(True, (R1, W0, R0, W1, R1, W0)), Element(False, (R0, W1)),
                  Element(True, (R1,))]


@cocotb.test()
async def test_custom_program_abort(dut):
    """A custom program aborted in each memory, with faults in both."""
    net, bench = await setup(dut, seed=404)
    rng = random.Random(404)
    index = 1
    node_id = NODE_IDS[index]
    all_mems = (1 << bench.num_mems) - 1
    per_pass = mb.operation_count(CUSTOM_PROGRAM, bench.addr_width)
    for stopped in range(bench.num_mems):
        for repair_en in (False, True):
            for mem in range(bench.num_mems):
                faults = [random_fault(rng, bench, kind) for kind in (mb.STUCK, mb.COUPLING_INVERT)]
                bench.set_faults(index, mem, faults)
                cocotb.log.info("memory %d: %s", mem, describe(faults))
            await bench.configure(node_id, all_mems, rng.randrange(4), repair_en, CUSTOM_PROGRAM)
            await bench.start(node_id)
            await wait_requests(bench, index, stopped, rng.randrange(per_pass // 4, per_pass // 2))
            await net.write_ok(node_id, mb.REG_COMMAND, mb.CMD_ABORT, settle=False)
            result = await bench.finish(index)
            label = f"ABORT in memory {stopped}, REPAIR_EN {int(repair_en)}"
            log_results({node_id: result})
            assert result.aborted, f"{label}: the model saw a complete run"
            assert all(code == mb.NOT_RUN for code in result.codes[stopped:]), f"{label}: {result.codes}"
            assert all(code != mb.NOT_RUN for code in result.codes[:stopped]), f"{label}: {result.codes}"
            assert not (result.passed or result.failed), f"{label}: a verdict after the ABORT"
            check_release(bench, index, bench.runs[index])
            await bench.check_registers(index, repair_registers(bench))

    # the same program to its end on the same memories
    await bench.configure(node_id, all_mems, mb.SOLID, False, CUSTOM_PROGRAM)
    results = await bench.run([node_id])
    log_results(results)
    assert results[node_id].failed, "faulty memories passed the custom program"
    net.check()


# =============================================================================
# rst_n in a scan stream, with a packet in the first cycle after it
# =============================================================================

def complete_scans(net, index, since_edge, length):
    """SCAN packets that left a node whole after an edge."""
    params = net.node_params[0]
    count = 0
    packet = []
    for edge, sop, data in net.words_out[index] + [(None, 1, 0)]:
        if edge is not None and edge <= since_edge:
            continue
        if sop:
            header = sm.join_words(packet[:params.header_words], params.bus_width)
            if len(packet) == length and sm.decode_header(header)["kind"] == sm.TYPE_SCAN:
                count += 1
            packet = []
        packet.append(data)
    return count


@cocotb.test()
async def test_reset_in_scan_stream_first_cycle(dut):
    """rst_n of each node alone in a scan stream, with a WRITE or READ to it
    whose start of packet is the first word it takes after the reset."""
    net = SnNetwork(dut, seed=405)
    await net.start()
    rng = random.Random(405)
    params = net.node_params[0]
    channels, width = net.num_channels, net.width
    payload_words = -(-3 * channels // width) + 1
    offsets = [0, channels, 2 * channels]
    header = params.header_words
    length = header + payload_words
    marker = mb.REG_MARCH0 + 3
    for trial, victim in enumerate(NODE_IDS * 2):
        index = net.index(victim)
        for k, node_id in enumerate(NODE_IDS):
            if not net.node(node_id).scan_enabled:
                await net.write_ok(node_id, sm.REG_SCAN_CTRL,
                                   sm.scan_ctrl_word(1, sm.MODE_UNLOAD, rng.randint(1, 6), payload_words, offsets[k]))
        counts = {node_id: await net.read_ok(node_id, sm.REG_SCAN_PACKETS) for node_id in NODE_IDS}

        # four SCAN packets, the packet for the victim, four more
        items = []
        for _ in range(4):
            capture = rng.random() < 0.4
            items += net.items(net.scan_words(rng.getrandbits(payload_words * width), capture))
            items += [(0, 0, 0)] * net.spacing_idle(capture)
        first = len(items)
        writing = trial < len(NODE_IDS)
        value = rng.getrandbits(32) & ~(1 << 14) & ~(1 << 30)
        control = (sm.write_packet(params, victim, marker, value) if writing
                   else sm.read_packet(params, victim, sm.REG_STATUS))
        items += net.items(control) + [(0, 0, 0)] * 2
        for _ in range(4):
            capture = rng.random() < 0.4
            items += net.items(net.scan_words(rng.getrandbits(payload_words * width), capture))
            items += [(0, 0, 0)] * net.spacing_idle(capture)

        # item j reaches node i at edge E + 2 + j + i, with E the edge before queueing
        clock = net.node_clock(index)
        await FallingEdge(clock)
        while net.queue:
            await FallingEdge(clock)
        queued = net.edge[index]
        arrival = queued + 2 + first + index
        first_high = arrival - 2
        assert_at = queued + rng.randint(2, first + index - 8)
        stream = cocotb.start_soon(net.send_stream(items))
        while net.edge[index] < assert_at:
            await FallingEdge(clock)
        net.drive_rst_n(victim, 0)
        while net.edge[index] < first_high - 1:
            await FallingEdge(clock)
        net.drive_rst_n(victim, 1)
        output = await stream
        await net.settle_all()
        net.check()

        label = (f"trial {trial}: rst_n of node {victim} low from edge {assert_at + 1} to {first_high - 1},"
                 f" {'WRITE' if writing else 'READ'} arriving at edge {arrival}")
        released = net.reset_edges(victim, "release")[-1]
        assert released == arrival, f"{label}: the node took its first word at edge {released}"
        answers = [p for p in net.split_packets(output) if p[0] == control[0] and len(p) == len(control)]
        assert len(answers) == 1, f"{label}: {len(answers)} copies of the packet left the tail"
        status = answers[0][-1]
        assert status & sm.STATUS_TAKEN and not status & sm.STATUS_REFUSED, f"{label}: status word 0x{status:x}"
        if writing:
            seen = await net.read_ok(victim, marker)
            assert seen == value, f"{label}: MARCH3 reads 0x{seen:x}, written 0x{value:x}"
        else:
            data = sm.join_words(answers[0][header:header + params.data_words], width)
            assert data & sm.STATUS_BUSY, f"{label}: STATUS 0x{data:x} in the release, BUSY expected"

        # nodes before the victim took every slice, the ones after it only the packets it passed whole
        passed = complete_scans(net, index, queued, length)
        for k, node_id in enumerate(NODE_IDS):
            seen = await net.read_ok(node_id, sm.REG_SCAN_PACKETS)
            if k < index:
                expected = counts[node_id] + 8
            elif k == index:
                expected = 0
            else:
                expected = counts[node_id] + passed
            assert seen == expected, f"{label}: node {node_id} SCAN_PACKETS {seen}, expected {expected}"
        assert passed < 8, f"{label}: the reset cut no SCAN packet"
        assert await net.read_ok(victim, sm.REG_SCAN_CTRL) == sm.SCAN_CTRL_RESET, f"{label}: SCAN_CTRL kept"
    for node_id in NODE_IDS:
        if net.node(node_id).scan_enabled:
            await net.write_ok(node_id, sm.REG_SCAN_CTRL, 0)
    net.check()


# =============================================================================
# sn_in_rst_n while the asynchronous node runs its BIST
# =============================================================================

@cocotb.test()
async def test_bridge_reset_under_bist(dut):
    """sn_in_rst_n alone during a BIST run of the asynchronous node, with
    READs crossing the bridge: the run and the node's registers go on."""
    net, bench = await setup(dut, seed=406)
    rng = random.Random(406)
    index = 1
    node_id = NODE_IDS[index]
    tail = NODE_IDS[2]
    params = net.node_params[0]
    per_pass = mb.operation_count(mb.decode_program(mb.MARCH_C_MINUS), bench.addr_width)
    for trial in range(4):
        bench.set_faults(index, trial % bench.num_mems, [random_fault(rng, bench, mb.STUCK)])
        await bench.configure(node_id, (1 << bench.num_mems) - 1, rng.randrange(4), bool(trial % 2))
        await bench.start(node_id)
        await wait_requests(bench, index, 0, rng.randrange(per_pass // 4, per_pass // 2))

        # every header differs, so that the scoreboard can tell the packets apart behind the bridge
        registers = [sm.REG_ID, sm.REG_CONFIG, mb.REG_MBIST_CTRL] + [mb.REG_MARCH0 + k for k in range(4)]
        rng.shuffle(registers)
        items = []
        for reg in registers:
            items += net.items(sm.read_packet(params, tail, reg))
            items += [(0, 0, 0)] * rng.randint(0, 3)
        stream = cocotb.start_soon(net.send_stream(items))
        await net.tx_cycles(rng.randint(4, 16))
        await FallingEdge(net.tx_clock)
        net.drive_sn_in_rst_n(0)
        while net.queue:
            await FallingEdge(net.tx_clock)
        for _ in range(rng.randint(1, 3)):
            await FallingEdge(net.tx_clock)

        # A READ of the node whose start reaches the bridge at the first edge
        # that samples the reset high. It reads CONFIG, because the scoreboard
        # matches packets by header across a reset and STATUS is read next.
        first_words = sm.read_packet(params, node_id, sm.REG_CONFIG)
        first = cocotb.start_soon(net.send_stream(net.items(first_words)))
        await FallingEdge(net.tx_clock)
        await FallingEdge(net.tx_clock)
        net.drive_sn_in_rst_n(1)
        high_from = net.edge[0] + 1
        await stream
        output = await first
        await net.cycles(40)
        net.check()

        # node 0 drives the word that the bridge samples at the next sn_in_clk edge
        label = f"trial {trial}"
        starts = [edge for edge, sop, data in net.words_out[0] if sop and data == first_words[0]]
        assert starts and starts[-1] + 1 == high_from, (f"{label}: the READ reached the bridge at edge"
                                                        f" {starts[-1:]} + 1, sn_in_rst_n high from {high_from}")
        carried = [p for p in net.split_packets(output) if p[:params.header_words] == first_words[:params.header_words]]
        assert len(carried) <= 1 and all(len(p) == len(first_words) for p in carried), (
            f"{label}: the READ in the first cycle after sn_in_rst_n left the tail as {carried}")
        cocotb.log.info("%s: the READ in the first cycle after sn_in_rst_n was %s", label,
                        "carried" if carried else "dropped")
        if carried:
            status = carried[0][-1]
            assert status & sm.STATUS_TAKEN and not status & sm.STATUS_REFUSED, f"{label}: status word 0x{status:x}"

        # a READ after the bound is carried, and the run is still going
        status = await net.read_ok(node_id, mb.REG_STATUS)
        assert status & mb.STATUS_BIST_ACTIVE, f"{label}: STATUS 0x{status:x}, the run stopped with sn_in_rst_n"
        result = await bench.finish(index)
        log_results({node_id: result})
        assert not result.aborted, f"{label}: the model saw an aborted run"
        await bench.check_registers(index, repair_registers(bench))
        bench.clear_faults()
    net.check()


# =============================================================================
# WRITE and SCAN packets cut by a bridge overflow at every word (S1)
# =============================================================================

@cocotb.test()
async def test_cut_by_overflow_every_word(dut):
    """A burst past the pacing rule cuts a broadcast WRITE, then a SCAN
    packet, at each of its words: node 0 acts once, the nodes behind the
    bridge commit and shift nothing."""
    rng = random.Random(407)
    net, probe, clk_edges, in_edges = await bridge_setup(dut, 407, FASTER_IN)
    net.bridge.allow_overflow = True
    packets = Packets(net, rng)
    model = sm.BridgeModel(clk_edges, in_edges)
    width = net.width
    packet_words = -(-net.num_channels // width) + 2
    for node_id in NODE_IDS:
        offset = rng.randrange(packet_words * width - net.num_channels + 1)
        await net.write_ok(node_id, sm.REG_SCAN_CTRL, sm.scan_ctrl_word(1, sm.MODE_UNLOAD, 2, packet_words, offset))
    slices = {node_id: 0 for node_id in NODE_IDS}

    for kind in ("write", "scan"):
        cuts = set()
        length = None
        for filler_length in range(sm.BRIDGE_DEPTH // 2, 3 * sm.BRIDGE_DEPTH):
            label = f"{kind} behind a {filler_length}-word filler"
            before, value = await fresh_value(net, packets)
            await quiet_point(net, in_edges)
            since = int(get_sim_time("ps"))
            plan = Plan(net, in_edges)
            filler = plan.add("filler", packets.filler(filler_length))
            if kind == "write":
                words = packets.write(sm.BROADCAST, MARKER_REG, value)
                victim = plan.add(kind, words, status=len(words) - 1)
            else:
                words = net.scan_words(rng.getrandbits(packet_words * width))
                victim = plan.add(kind, words, loose=True)
            length = len(words)
            plan.idle(4)

            # the first word dropped lies between the FIFO depth and the model's certain overflow
            burst = filler.samples + victim.samples
            last = model.certain_overflow(burst)
            last = len(burst) if last is None else last
            first = min(sm.BRIDGE_DEPTH, last)
            filler.overflow = (min(first, filler_length), min(last, filler_length))
            victim.overflow = (0, length)
            await run_plan(net, plan)
            check_inputs(probe, plan, label)
            counts = check_outputs(model, probe, plan, since, label, cuts=2)
            count = counts.get(kind, 0)
            cuts.add(count)
            label += f", {count} of {length} words past node {MIDDLE}"
            cocotb.log.info("%s", label)

            if kind == "write":
                await check_write_commits(net, label, sm.BROADCAST, value, before, count, length)
            else:
                slices[HEAD] += 1
                if count == length:
                    slices[MIDDLE] += 1
                    slices[TAIL] += 1
                else:
                    pulses = [t for index in (1, 2) for t in probe.pulses[index] if t > since]
                    assert not pulses, f"{label}: core_clk pulsed behind the cut at {pulses[:4]} ps"
                for node_id in NODE_IDS:
                    seen = await net.read_ok(node_id, sm.REG_SCAN_PACKETS)
                    assert seen == slices[node_id], f"{label}: node {node_id} took {seen} slices, {slices[node_id]}" \
                                                    " expected"
            if 0 < count < length:
                assert len(tail_packets(net, words[0])[-1]) == count, f"{label}: no short packet at the tail"
            await net.write_ok(MIDDLE, sm.REG_STATUS, sm.STATUS_OVERFLOW)

            # longer fillers only drop the packet whole
            if count == 0 and set(range(1, length)) <= cuts:
                break
        cocotb.log.info("%s: words past node %d %s", kind, MIDDLE, sorted(cuts))
        assert set(range(1, length)) <= cuts, f"{kind}: the sweep missed a cut position, words past {sorted(cuts)}"
    net.check()


# =============================================================================
# sn_in_rst_n in a scan stream, with a SCAN packet in the first cycle after it
# =============================================================================

def scan_headers(net, index, since_edge):
    """(header, words) of every packet that left a node after an edge."""
    params = net.node_params[0]
    packets = []
    for edge, sop, data in net.words_out[index]:
        if edge <= since_edge:
            continue
        if sop or not packets:
            packets.append([])
        packets[-1].append(data)
    return [(sm.join_words(p[:params.header_words], params.bus_width), len(p)) for p in packets]


@cocotb.test()
async def test_bridge_reset_in_scan_stream(dut):
    """sn_in_rst_n alone in a scan stream: the scan hosts behind the bridge
    keep scanning, a cut packet shifts nothing, the packet in the first
    cycle after the reset passes whole or not at all, and the packets after
    the bound pass once."""
    net = SnNetwork(dut, seed=408)
    await net.start()
    rng = random.Random(408)
    channels, width = net.num_channels, net.width
    params = net.node_params[0]
    payload_words = -(-3 * channels // width) + 1
    length = params.header_words + payload_words
    for k, node_id in enumerate(NODE_IDS):
        await net.write_ok(node_id, sm.REG_SCAN_CTRL,
                           sm.scan_ctrl_word(1, sm.MODE_UNLOAD, rng.randint(1, 6), payload_words, k * channels))
    serial = 0
    for trial in range(4):
        label = f"trial {trial}"
        counts = {node_id: await net.read_ok(node_id, sm.REG_SCAN_PACKETS) for node_id in NODE_IDS}
        since = {index: net.edge[index] for index in range(len(NODE_IDS))}

        # The NODE field of a SCAN packet is free, so every packet gets its
        # own header. The scoreboard matches packets by header across a reset.
        def stream(count):
            nonlocal serial
            headers = []
            for _ in range(count):
                headers.append(serial & 0x3F)
                serial += 1
            captures = [rng.random() < 0.3 for _ in headers]
            payloads = [rng.getrandbits(payload_words * width) for _ in headers]
            return cocotb.start_soon(net.scan_stream(payloads, captures, nodes=headers)), headers

        before, _ = stream(8)
        await net.tx_cycles(rng.randint(6, 30))
        await FallingEdge(net.tx_clock)
        net.drive_sn_in_rst_n(0)
        while net.queue:
            await FallingEdge(net.tx_clock)
        for _ in range(rng.randint(1, 3)):
            await FallingEdge(net.tx_clock)
        first, first_header = stream(1)
        await FallingEdge(net.tx_clock)
        await FallingEdge(net.tx_clock)
        net.drive_sn_in_rst_n(1)
        high_from = net.edge[0] + 1
        await before
        await first

        # well past the bound of 8 sn_in_clk plus 6 clk cycles
        await net.cycles(40)
        after, after_headers = stream(3)
        await after
        await net.cycles(40)
        net.check()

        starts = [edge for edge, sop, data in net.words_out[0] if sop and edge > since[0]
                  and sm.decode_header(sm.join_words([data], width))["node"] == first_header[0]]
        assert len(starts) == 1 and starts[0] + 1 == high_from, (
            f"{label}: the first packet reached the bridge after edges {starts}, sn_in_rst_n high from {high_from}")
        passed = scan_headers(net, 1, since[1])
        nodes = [sm.decode_header(header)["node"] for header, _ in passed]
        assert len(nodes) == len(set(nodes)), f"{label}: a packet left node {NODE_IDS[1]} twice: {nodes}"
        whole = {sm.decode_header(header)["node"] for header, words in passed if words == length}
        first_words = [words for header, words in passed if sm.decode_header(header)["node"] == first_header[0]]
        assert first_words in ([], [length]), f"{label}: the first packet after the reset passed {first_words} words"
        missing = [h for h in after_headers if h not in whole]
        assert not missing, f"{label}: packets {missing} after the bound did not pass whole"
        cocotb.log.info("%s: %d of 12 packets passed the bridge whole, the first packet after the reset %s", label,
                        len(whole), "passed" if first_words else "was dropped")
        assert len(whole) < 12, f"{label}: the reset cut no packet"

        expected = {NODE_IDS[0]: counts[NODE_IDS[0]] + 12}
        for node_id in NODE_IDS[1:]:
            expected[node_id] = counts[node_id] + len(whole)
        for node_id in NODE_IDS:
            seen = await net.read_ok(node_id, sm.REG_SCAN_PACKETS)
            assert seen == expected[node_id], \
                f"{label}: node {node_id} SCAN_PACKETS {seen}, {expected[node_id]} expected"
            status = await net.read_ok(node_id, sm.REG_STATUS)
            flags = sm.STATUS_OVERRUN | sm.STATUS_SCAN_FAIL | sm.STATUS_OVERFLOW
            assert status & sm.STATUS_SCAN_READY and not status & flags, f"{label}: node {node_id} STATUS 0x{status:x}"
    for node_id in NODE_IDS:
        await net.write_ok(node_id, sm.REG_SCAN_CTRL, 0)
    net.check()


# =============================================================================
# Repair ports of an absent spare kind
# =============================================================================

def absent_port_values(bench, index):
    """Values of the repair ports whose spare count is zero, by port name."""
    dut = bench.net.dut
    mems = max(bench.num_mems, 1)
    values = {}
    if bench.spare_rows == 0:
        values["mem_row_en"] = field_of(dut.mem_row_en, index, mems)
        values["mem_row_addr"] = field_of(dut.mem_row_addr, index, mems * bench.addr_width)
    if bench.spare_cols == 0:
        values["mem_col_en"] = field_of(dut.mem_col_en, index, mems)
        values["mem_col_idx"] = field_of(dut.mem_col_idx, index, mems * 6)
    return values


def check_absent_ports(bench, what):
    for index in range(len(NODE_IDS)):
        for name, value in absent_port_values(bench, index).items():
            assert value == 0, f"node {NODE_IDS[index]} {name} 0x{value:x} {what}, expected zero"


@cocotb.test()
async def test_absent_spare_ports_zero(dut):
    """A repair port of a spare kind with a count of zero reads zero after
    reset, after a run with REPAIR_EN and after chain shifts."""
    net, bench = await setup(dut, seed=611)
    rng = random.Random(611)
    assert bench.spare_rows == 0 or bench.spare_cols == 0, "the configuration has both spare kinds"
    check_absent_ports(bench, "after reset")

    # repair runs on every node
    for index in range(len(NODE_IDS)):
        bench.set_faults(index, 0, [random_fault(rng, bench, mb.STUCK) for _ in range(2)])
        await bench.configure(NODE_IDS[index], 1, mb.SOLID, True, mb.MARCH_C_MINUS)
    results = await bench.run()
    log_results(results)
    check_absent_ports(bench, "after a run with REPAIR_EN")

    # ones through the whole chain
    for index in range(len(NODE_IDS)):
        chain = RepairChain(bench, index)
        if chain.length:
            await chain.shift([1] * chain.length)
        check_absent_ports(bench, "after shifting ones into the chain")
    net.check()
