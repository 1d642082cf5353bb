# =============================================================================
# test_sn_handshake.py : quiesce and core reset handshakes at the ports
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge, Timer

import sn_model as sm
from sn_env import NODE_IDS, SnNetwork
from sn_model import (
    CMD_ABORT, CMD_APPLY, CMD_BIST_START, MODE_UNLOAD, REG_COMMAND, REG_SCAN_CTRL, REG_SCAN_PACKETS, REG_STATUS,
    STATUS_BUSY, STATUS_SCAN_READY, scan_ctrl_word,
)

SN_CONFIGS = {"*": ["default", "w8"]}

# acknowledge inputs pass a two-flop synchronizer
SYNC_EDGES = 2


# =============================================================================
# Port analysis
# =============================================================================

class Timeline:
    """Port samples of one node from a given edge on, indexed by edge."""

    def __init__(self, net, node_id, first_edge):
        self.ports = net.ports[net.index(node_id)]
        self.node_id = node_id
        self.first = max(first_edge, self.ports.edges[0])
        self.last = self.ports.edges[-1]

    def value(self, name, edge):
        return getattr(self.ports, name)[self.ports.at(edge)]

    def edges(self, start=None, stop=None):
        return range(self.first if start is None else start, (self.last if stop is None else stop) + 1)

    def rise(self, name, start=None, stop=None):
        """First edge after which the signal is high, having been low before."""
        for edge in self.edges(start, stop):
            if self.value(name, edge) and (edge == self.ports.edges[0] or not self.value(name, edge - 1)):
                return edge
        return None

    def fall(self, name, start=None, stop=None):
        for edge in self.edges(start, stop):
            if not self.value(name, edge) and self.value(name, edge - 1):
                return edge
        return None

    def pulses(self, start=None, stop=None):
        return [e for e in self.edges(start, stop) if self.value("core_clk", e)]

    def dump(self, start, stop):
        """Port values per edge, for a failure message."""
        names = ("core_clk", "scan_en", "scan_mode", "quiesce_req", "quiesce_ack", "reset_req", "reset_ack",
                 "mem_en", "func_mem_en")
        rows = [f"{'edge':>6} " + " ".join(f"{n[:9]:>9}" for n in names)]
        for edge in self.edges(max(start, self.ports.edges[0]), min(stop, self.last)):
            rows.append(f"{edge:>6} " + " ".join(f"{self.value(n, edge):>9}" for n in names))
        return "\n".join(rows)


def check_entry(line, label):
    """Four-phase entry: request, acknowledge seen, clock stop with scan_mode."""
    request = line.rise("quiesce_req")
    assert request is not None, f"{label}: quiesce_req never rose"
    ack = line.rise("quiesce_ack", request)
    assert ack is not None, f"{label}: quiesce_ack never rose"
    mode = line.rise("scan_mode", request)
    assert mode is not None, f"{label}: scan_mode never rose"
    assert mode >= ack + SYNC_EDGES + 1, f"{label}: scan_mode at edge {mode}, acknowledge only at {ack}"
    assert line.value("scan_en", mode), f"{label}: core_scan_en did not rise with scan_mode"
    assert not line.value("scan_en", mode - 1), f"{label}: core_scan_en rose before scan_mode"
    # the core clock ran free until the gate closed, and not after
    free = line.edges(request, mode)
    stopped = [e for e in free if not line.value("core_clk", e)]
    assert not stopped, f"{label}: core clock stopped at edges {stopped[:4]} before the acknowledge"
    assert all(line.value("quiesce_req", e) for e in line.edges(request)), f"{label}: quiesce_req fell"
    return mode


def check_exit(line, start, label, failures, last_activity=None, collars=True):
    """Exit or release order from edge start, with the S4 rules.

    At the edge A at which the node sees core_reset_ack the collars return
    to functional, core_clk pulses again from edge A + 2 and core_reset_req
    falls at edge A + 3. Violations go to failures, so that later rounds
    still run. Returns the edge of the first free pulse.
    """
    errors = []
    reset_req = line.rise("reset_req", start) if not line.value("reset_req", start) else start
    assert reset_req is not None, f"{label}: core_reset_req never rose"
    if line.value("scan_mode", reset_req) or line.value("scan_en", reset_req):
        errors.append("scan_mode or scan enable still high when core_reset_req rose")
    ack = line.rise("reset_ack", reset_req)
    assert ack is not None, f"{label}: core_reset_ack never rose"
    seen = ack + SYNC_EDGES
    quiet_from = last_activity + 1 if last_activity is not None else start
    running = line.pulses(seen + 1)
    assert running, f"{label}: the core clock never ran after core_reset_ack\n" + line.dump(start, line.last)
    first_free = running[0]
    early = line.pulses(quiet_from, first_free - 1)
    if early:
        errors.append(f"core_clk pulses at edges {early} between the last scan activity (edge {last_activity}) "
                      f"and the acknowledge")
    if len(running) < 3 or running[:3] != list(range(first_free, first_free + 3)):
        errors.append(f"core clock not free-running from edge {first_free}")
    drop = line.fall("reset_req", reset_req + 1)
    assert drop is not None, f"{label}: core_reset_req never fell"
    seen_edge = first_free - 2
    if collars:
        switch = next((e for e in line.edges(quiet_from) if line.value("mem_en", e)), None)
        assert switch is not None, f"{label}: the collars never passed a functional request"
        seen_edge = switch
        if switch < seen:
            errors.append(f"collars passed requests from edge {switch}, before the acknowledge was seen")
        if first_free != switch + 2:
            errors.append(f"collars returned at edge {switch}, the first free core_clk pulse is at edge "
                          f"{first_free}, not two edges later")
        functional = [e for e in line.edges(switch, line.last)
                      if line.value("mem_en", e) != line.value("func_mem_en", e)]
        if functional:
            errors.append(f"functional requests not passed at edges {functional[:4]}")
    if drop != seen_edge + 3:
        errors.append(f"core_reset_req fell at edge {drop}, the acknowledge was seen at edge {seen_edge}")
    held_pulses = [e for e in running if e <= drop and line.value("reset_req", e - 1)]
    if len(held_pulses) < 2:
        errors.append(f"only {len(held_pulses)} core_clk pulses with core_reset_req high")
    ack_low = line.fall("reset_ack", drop)
    assert ack_low is not None, f"{label}: core_reset_ack never fell"
    if line.value("quiesce_req", drop):
        quiesce_drop = line.fall("quiesce_req", drop)
        assert quiesce_drop is not None, f"{label}: quiesce_req never fell"
        if quiesce_drop < ack_low + SYNC_EDGES:
            errors.append(f"quiesce_req fell at edge {quiesce_drop}, core_reset_ack low only at {ack_low}")
    if errors:
        failures.append(f"{label}: " + "; ".join(errors) + "\n" + line.dump(start, first_free + 4))
    return first_free


async def hold_until(net, node_id, condition, max_cycles=2000):
    clock = net.node_clock(net.index(node_id))
    for _ in range(max_cycles):
        if condition():
            return
        await RisingEdge(clock)
    raise AssertionError(f"node {node_id}: condition never met")


def slice_words(net):
    return -(-net.num_channels // net.width) + 1


# =============================================================================
# Entry and exit
# =============================================================================

@cocotb.test()
async def test_entry_exit_order(dut):
    """Four-phase order of entry and exit with varied acknowledge delays, and S4 at scan exit."""
    net = await setup(dut, 51)
    failures = []
    rng = random.Random(51)
    words = slice_words(net)
    for round_index in range(6):
        node_id = NODE_IDS[round_index % 3]
        net.set_delays(node_id, quiesce=(rng.randint(0, 12), rng.randint(0, 12)),
                       reset=(rng.randint(0, 12), rng.randint(0, 12)))
        net.functional_traffic(node_id)
        await net.cycles(4)
        index = net.index(node_id)
        start = net.ports[index].edges[-1]
        config = scan_ctrl_word(1, MODE_UNLOAD, rng.randint(1, 6), words, 0)
        await net.write_ok(node_id, REG_SCAN_CTRL, config)
        await net.cycles(6)
        line = Timeline(net, node_id, start)
        label = f"round {round_index} node {node_id} entry"
        mode = check_entry(line, label)
        # the collars switch one edge before the gate closes
        switch = next((e for e in line.edges(line.rise("quiesce_req")) if not line.value("mem_en", e)), None)
        assert switch == mode - 1, f"{label}: collars switched at edge {switch}, the gate closed at edge {mode}"
        held = [e for e in line.edges(switch) if line.value("mem_en", e)]
        assert not held, f"{label}: functional requests passed at edges {held[:4]} while held"
        assert not line.pulses(mode + 1), f"{label}: core_clk pulses at {line.pulses(mode + 1)[:4]} while held"

        # a few packets, then exit
        captures = [rng.random() < 0.5 for _ in range(3)]
        await net.scan_stream([rng.getrandbits(words * net.width) for _ in captures], captures)
        last_pulse = net.ports[index].edges[-1 - net.ports[index].core_clk[::-1].index(1)]
        start = net.ports[index].edges[-1]
        await net.write_ok(node_id, REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE)
        await net.cycles(8)
        line = Timeline(net, node_id, start)
        check_exit(line, start, f"round {round_index} node {node_id} exit", failures, last_activity=last_pulse)
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & STATUS_BUSY, f"node {node_id} busy after exit, 0x{status:x}"
        net.functional_traffic(node_id, False)
    net.check()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_release_after_reset(dut):
    """Release after rst_n: waits for each acknowledge, clock closed until core_reset_ack."""
    net = await setup(dut, 52)
    failures = []
    rng = random.Random(52)
    for round_index, node_id in enumerate(NODE_IDS + NODE_IDS[:1]):
        index = net.index(node_id)
        net.functional_traffic(node_id)
        reset_responder = net.core_reset[index]
        quiesce_responder = net.quiesce[index]
        # hold core_reset_ack low, and quiesce_ack high, past the release
        reset_responder.auto = False
        reset_responder.set_ack(0)
        quiesce_responder.auto = False
        quiesce_responder.set_ack(1)
        start = net.ports[index].edges[-1]
        net.drive_rst_n(node_id, 0)
        await net.cycles(rng.randint(4, 9))
        net.drive_rst_n(node_id, 1)
        for _ in range(40):
            await RisingEdge(net.dut.clk)
        effect = net.reset_edges(node_id)[-1]
        line = Timeline(net, node_id, start)
        in_reset = line.edges(effect + 1)
        assert all(line.value("reset_req", e) for e in in_reset), "core_reset_req low during reset or release"
        assert not any(line.value("quiesce_req", e) for e in in_reset), "quiesce_req high during reset or release"
        assert not any(line.value("scan_mode", e) or line.value("scan_en", e) for e in in_reset), "scan outputs"
        assert not line.pulses(effect + 1), f"core_clk pulses {line.pulses(effect + 1)[:4]} before core_reset_ack"
        assert not any(line.value("mem_en", e) for e in in_reset), "collars passed requests before the release"
        value, taken, refused = await net.read(node_id, REG_STATUS)
        assert taken and value & STATUS_BUSY, f"STATUS 0x{value:x} while waiting for core_reset_ack"
        for reg, command in ((REG_COMMAND, CMD_APPLY), (REG_COMMAND, CMD_BIST_START),
                             (REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, slice_words(net), 0))):
            if reg == REG_COMMAND and not net.num_mems:
                continue
            taken, refused = await net.write(node_id, reg, command, settle=False)
            assert taken and refused, f"start 0x{command:x} taken during the release"

        # acknowledge, then the clock runs and the request falls, BUSY holds for quiesce_ack
        reset_responder.set_ack(1)
        reset_responder.auto = True
        await net.cycles(30)
        line = Timeline(net, node_id, start)
        check_exit(line, effect, f"round {round_index} node {node_id} release", failures, last_activity=effect)
        value, _, _ = await net.read(node_id, REG_STATUS)
        assert value & STATUS_BUSY, f"BUSY fell with quiesce_ack still high, STATUS 0x{value:x}"
        quiesce_responder.set_ack(0)
        quiesce_responder.auto = True
        await net.settle(node_id)
        value = await net.read_ok(node_id, REG_STATUS)
        assert not value & STATUS_BUSY, f"BUSY after the release, STATUS 0x{value:x}"
        net.functional_traffic(node_id, False)
    net.check()
    assert not failures, "\n".join(failures)


# =============================================================================
# S4: no core clock between the last scan pulse and core_reset_ack
# =============================================================================

async def scan_session(net, rng, node_id, settle=2):
    words = slice_words(net)
    await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, settle, words, 0))
    return words


def last_pulse_edge(net, node_id):
    ports = net.ports[net.index(node_id)]
    return ports.edges[-1 - ports.core_clk[::-1].index(1)]


@cocotb.test()
async def test_abort_mid_scan(dut):
    """ABORT between packets and during a capture sequence ends with a clean exit."""
    net = await setup(dut, 53)
    failures = []
    rng = random.Random(53)
    params = net.node_params[0]
    for round_index in range(4):
        node_id = NODE_IDS[round_index % 3]
        index = net.index(node_id)
        net.functional_traffic(node_id)
        settle = 6
        words = await scan_session(net, rng, node_id, settle)
        await net.scan_stream([rng.getrandbits(words * net.width) for _ in range(3)])
        # the ABORT follows a CAPTURE packet at once, so it commits inside the pulse sequence when round is odd
        items = net.items(net.scan_words(rng.getrandbits(words * net.width), capture=True))
        if round_index % 2 == 0:
            items += [(0, 0, 0)] * 20
        start = net.ports[index].edges[-1]
        items += net.items(sm.write_packet(params, node_id, REG_COMMAND, CMD_ABORT))
        output = await net.send_stream(items + [(0, 0, 0)] * 4)
        status_word = output[-1][2]
        assert status_word & 3 == sm.STATUS_TAKEN, f"ABORT of the scan host: status word 0x{status_word:x}"
        await net.settle_all()
        await net.cycles(8)
        line = Timeline(net, node_id, start)
        pulses = line.pulses(start)
        assert len(pulses) >= 3 and pulses[1] == pulses[2] - 1, f"capture pair missing: pulses {pulses[:4]}"
        check_exit(line, pulses[2], f"round {round_index} node {node_id} abort", failures,
                   last_activity=pulses[2])
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & (STATUS_BUSY | STATUS_SCAN_READY), f"STATUS 0x{status:x} after ABORT"
        assert await net.read_ok(node_id, REG_SCAN_CTRL) & sm.SCAN_ENABLE == 0, "ENABLE still set after ABORT"
        assert await net.read_ok(node_id, REG_SCAN_PACKETS) == 4, "SCAN_PACKETS after ABORT"
        net.functional_traffic(node_id, False)
    net.check()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_rst_n_mid_scan(dut):
    """rst_n in a scan stream: no core clock until the node sees core_reset_ack."""
    net = await setup(dut, 54)
    failures = []
    rng = random.Random(54)
    for round_index in range(4):
        node_id = NODE_IDS[round_index % 3]
        index = net.index(node_id)
        net.functional_traffic(node_id)
        net.set_delays(node_id, reset=(rng.randint(2, 15), rng.randint(0, 6)))
        words = await scan_session(net, rng, node_id, rng.randint(1, 6))
        captures = [rng.random() < 0.5 for _ in range(6)]
        payloads = [rng.getrandbits(words * net.width) for _ in captures]
        stream = cocotb.start_soon(net.scan_stream(payloads, captures))
        await net.cycles(rng.randint(5, 30))
        start = net.ports[index].edges[-1]
        net.drive_rst_n(node_id, 0)
        await net.cycles(rng.randint(3, 8))
        net.drive_rst_n(node_id, 1)
        await stream
        await net.settle_all()
        await net.cycles(8)
        effect = net.reset_edges(node_id)[-1]
        line = Timeline(net, node_id, start)
        check_exit(line, effect, f"round {round_index} node {node_id} rst_n", failures, last_activity=effect)
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & STATUS_BUSY, f"STATUS 0x{status:x} after the release"
        assert await net.read_ok(node_id, REG_SCAN_CTRL) == sm.SCAN_CTRL_RESET, "SCAN_CTRL not reset"
        net.functional_traffic(node_id, False)
    net.check()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_entry_abandoned(dut):
    """A disable or ABORT before quiesce_ack is seen abandons the entry; after it, the exit follows."""
    net = await setup(dut, 56)
    rng = random.Random(56)
    params = net.node_params[0]
    words = slice_words(net)
    for round_index in range(6):
        node_id = NODE_IDS[round_index % 3]
        index = net.index(node_id)
        net.functional_traffic(node_id)
        responder = net.quiesce[index]
        responder.rise_delay = 12
        config = scan_ctrl_word(1, MODE_UNLOAD, 2, words, 0)
        stop = (sm.write_packet(params, node_id, REG_SCAN_CTRL, 0) if round_index % 2
                else sm.write_packet(params, node_id, REG_COMMAND, CMD_ABORT))
        start = net.ports[index].edges[-1]
        late = round_index >= 3
        items = net.items(sm.write_packet(params, node_id, REG_SCAN_CTRL, config))
        items += [(0, 0, 0)] * (24 if late else 0) + net.items(stop)
        output = await net.send_stream(items)
        packets = net.split_packets(output)
        assert packets[1][-1] & 3 == sm.STATUS_TAKEN, f"round {round_index}: stop not taken cleanly"
        await net.settle_all()
        await net.cycles(8)
        net.check()
        line = Timeline(net, node_id, start)
        ack = line.rise("quiesce_ack", start)
        took = line.rise("scan_mode", start) is not None
        label = f"round {round_index} node {node_id}"
        if late:
            assert took, f"{label}: the core was not taken although the stop came after quiesce_ack"
        else:
            assert not took, f"{label}: an abandoned entry took the core"
            assert line.rise("reset_req", start) is None, f"{label}: core_reset_req rose for an abandoned entry"
            stopped = [e for e in line.edges(start) if not line.value("core_clk", e)]
            assert not stopped, f"{label}: core clock stopped at edges {stopped[:4]}"
            held = [e for e in line.edges(start) if line.value("mem_en", e) != line.value("func_mem_en", e)]
            assert not held, f"{label}: collars held at edges {held[:4]}"
            drop = line.fall("quiesce_req", start)
            assert drop is not None and (ack is None or drop < ack + 40), f"{label}: quiesce_req not dropped"
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & (STATUS_BUSY | STATUS_SCAN_READY), f"{label}: STATUS 0x{status:x}"
        responder.rise_delay = 3
        net.functional_traffic(node_id, False)
    net.check()


# =============================================================================
# Refusals while busy
# =============================================================================

@cocotb.test()
async def test_refusals_while_busy(dut):
    net = await setup(dut, 55)
    words = slice_words(net)
    node_id = NODE_IDS[1]
    index = net.index(node_id)
    starts = [(REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, words, 0))]
    if net.num_mems:
        starts += [(REG_COMMAND, CMD_BIST_START), (REG_COMMAND, CMD_APPLY)]

    # entry held by a late quiesce_ack
    net.quiesce[index].auto = False
    taken, refused = await net.write(node_id, REG_SCAN_CTRL, starts[0][1], settle=False)
    assert taken and not refused, "enable refused"
    for reg, value in starts:
        taken, refused = await net.write(node_id, reg, value, settle=False)
        assert taken and refused, f"0x{value:x} to 0x{reg:02x} taken during the entry"
    status, _, _ = await net.read(node_id, REG_STATUS)
    assert status & STATUS_BUSY and not status & STATUS_SCAN_READY, f"STATUS 0x{status:x} during the entry"
    net.quiesce[index].auto = True
    await net.settle(node_id)

    # exit held by a late core_reset_ack
    net.core_reset[index].auto = False
    start = net.ports[index].edges[-1]
    taken, refused = await net.write(node_id, REG_SCAN_CTRL, 0, settle=False)
    assert taken and not refused, "disable refused"
    await net.cycles(10)
    for reg, value in starts:
        taken, refused = await net.write(node_id, reg, value, settle=False)
        assert taken and refused, f"0x{value:x} to 0x{reg:02x} taken during the exit"
    status, _, _ = await net.read(node_id, REG_STATUS)
    assert status & STATUS_BUSY, f"STATUS 0x{status:x} during the exit"
    line = Timeline(net, node_id, start)
    assert not line.pulses(), f"core clock ran before core_reset_ack, at edges {line.pulses()[:4]}"
    net.core_reset[index].auto = True
    await net.settle(node_id)
    status = await net.read_ok(node_id, REG_STATUS)
    assert not status & STATUS_BUSY, f"STATUS 0x{status:x} after the exit"
    net.check()


# =============================================================================
# Acknowledges from before rst_n
# =============================================================================

def check_four_phase(line, start, label):
    """Each request rises only after its acknowledge has been low for three
    edges, the synchronizer and the request flop."""
    errors = []
    for request, acknowledge in (("reset_req", "reset_ack"), ("quiesce_req", "quiesce_ack")):
        for edge in line.edges(max(start, line.ports.edges[0] + SYNC_EDGES + 1)):
            if line.value(request, edge) and not line.value(request, edge - 1):
                high = [e for e in range(edge - SYNC_EDGES - 1, edge) if line.value(acknowledge, e)]
                if high:
                    errors.append(f"{request} rose at edge {edge} with {acknowledge} high at edges {high}")
    assert not errors, f"{label}: " + "; ".join(errors) + "\n" + line.dump(start, line.last)


async def exit_with_reset(net, node_id, offset, low_cycles, words, rng):
    """Runs an exit and pulses rst_n low_cycles long, offset cycles after
    core_reset_req falls at the port. Returns the first edge of the round."""
    index = net.index(node_id)
    config = scan_ctrl_word(1, MODE_UNLOAD, rng.randint(1, 6), words, 0)
    await net.write_ok(node_id, REG_SCAN_CTRL, config)
    start = net.ports[index].edges[-1]
    disable = cocotb.start_soon(net.write(node_id, REG_SCAN_CTRL, 0, settle=False))
    await hold_until(net, node_id, lambda: net.ports[index].reset_req[-1])
    await hold_until(net, node_id, lambda: not net.ports[index].reset_req[-1])
    await net.cycles(offset)
    net.drive_rst_n(node_id, 0)
    await net.cycles(low_cycles)
    net.drive_rst_n(node_id, 1)
    await disable
    return start


async def release_checked(net, node_id, start, label, failures):
    """Checks the release that follows a reset from edge start, and that the
    node then stays idle with both handshakes at rest."""
    index = net.index(node_id)
    await net.settle(node_id)
    await net.cycles(12)
    effect = net.reset_edges(node_id)[-1]
    line = Timeline(net, node_id, start)
    check_four_phase(line, start, label)
    check_exit(line, effect, label, failures, last_activity=effect)
    status = await net.read_ok(node_id, REG_STATUS)
    assert not status & STATUS_BUSY, f"{label}: STATUS 0x{status:x} after the release"
    idle = net.ports[index].edges[-1]
    await net.cycles(40)
    line = Timeline(net, node_id, idle)
    active = [e for e in line.edges() if line.value("reset_req", e) or line.value("reset_ack", e)]
    assert not active, f"{label}: core reset handshake active at edges {active[:4]} after the node went idle"


@cocotb.test()
async def test_reset_old_core_reset_ack(dut):
    """rst_n while core_reset_ack still answers the exit's request that has fell, swept over lags and resets."""
    net = await setup(dut, 57)
    failures = []
    rng = random.Random(57)
    words = slice_words(net)

    # the case first: acknowledge low 14 cycles after the request, rst_n low 8 cycles from 3 cycles after it
    rounds = [(13, 3, 0, 3, 8)]
    for _ in range(23):
        fall, lag = rng.randint(2, 16), rng.choice([0, 0, 4, 9])
        rounds.append((fall, rng.randint(0, 6), lag, rng.randint(0, fall + lag + 2), rng.randint(1, 10)))
    old_high = 0
    for round_index, (fall, rise, lag, offset, low) in enumerate(rounds):
        node_id = NODE_IDS[round_index % 3]
        index = net.index(node_id)
        responder = net.core_reset[index]
        net.set_delays(node_id, reset=(rise, fall))
        responder.lag = lag
        net.functional_traffic(node_id)
        start = await exit_with_reset(net, node_id, offset, low, words, rng)
        label = (f"round {round_index} node {node_id}, acknowledge lags {rise}/{fall} + {lag}, rst_n low"
                 f" {low} cycles from {offset} after the request fell")
        line = Timeline(net, node_id, start)
        effect = net.reset_edges(node_id)[-1]
        old_high += line.value("reset_ack", effect) and not line.value("reset_req", effect - 1)
        if round_index == 0:
            assert line.value("reset_ack", effect), f"{label}: core_reset_ack fell before rst_n took effect"
        await release_checked(net, node_id, start, label, failures)
        responder.lag = 0
        net.functional_traffic(node_id, False)
    dut._log.info("%d of %d resets met an old core_reset_ack", old_high, len(rounds))
    assert old_high >= len(rounds) // 2, f"only {old_high} resets met an old acknowledge"
    net.check()
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_power_up_core_reset_ack_high(dut):
    """core_reset_ack high from power-up through rst_n, then a plain four-phase SoC."""
    net = SnNetwork(dut, seed=58)
    rng = random.Random(58)
    bring_up = cocotb.start_soon(net.start(release=False))
    await Timer(1, unit="ps")
    for responder in net.core_reset:
        responder.auto = False
        responder.set_ack(1)
    await bring_up
    failures = []
    for node_id in NODE_IDS:
        await net.cycles(rng.randint(0, 12))
        responder = net.core_reset[net.index(node_id)]
        responder.fall_delay = rng.randint(2, 12)
        responder.auto = True
    initial = [net.ports[k].reset_req[0] for k in range(len(NODE_IDS))]
    dut._log.info("core_reset_req at the first edge, from random initial state: %s", initial)
    for node_id in NODE_IDS:
        label = f"power-up node {node_id}"
        await net.settle(node_id)
        line = Timeline(net, node_id, 0)
        check_four_phase(line, 0, label)
        first = line.ports.edges[0]
        release = net.reset_edges(node_id, "release")[0]
        assert all(line.value("reset_ack", e) for e in line.edges(first, release)), \
            f"{label}: core_reset_ack fell in reset"
        check_exit(line, first, label, failures, last_activity=first, collars=False)
        status = await net.read_ok(node_id, REG_STATUS)
        assert not status & STATUS_BUSY, f"{label}: STATUS 0x{status:x} after the release"

    # a scan session and its exit with the same SoC
    words = slice_words(net)
    for node_id in NODE_IDS:
        index = net.index(node_id)
        start = net.ports[index].edges[-1]
        await net.write_ok(node_id, REG_SCAN_CTRL, scan_ctrl_word(1, MODE_UNLOAD, 2, words, 0))
        held = net.ports[index].edges[-1]
        await net.write_ok(node_id, REG_SCAN_CTRL, 0)
        await net.cycles(8)
        line = Timeline(net, node_id, start)
        check_four_phase(line, start, f"node {node_id} after power-up")
        check_exit(line, held, f"node {node_id} exit after power-up", failures, last_activity=held, collars=False)
    net.check()
    assert not failures, "\n".join(failures)


async def setup(dut, seed, **kwargs):
    net = SnNetwork(dut, seed=seed)
    await net.start(**kwargs)
    return net
