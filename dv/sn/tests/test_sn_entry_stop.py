# =============================================================================
# test_sn_entry_stop.py : stops in the entry against a late acknowledge
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge

import sn_mbist_model as mb
import sn_model as sm
from sn_env import NODE_IDS, SnNetwork
from sn_model import (
    CMD_ABORT, CMD_APPLY, CMD_BIST_START, MODE_UNLOAD, REG_COMMAND, REG_SCAN_CTRL, REG_STATUS, STATUS_BIST_ACTIVE,
    STATUS_BUSY, STATUS_SCAN_READY, scan_ctrl_word, write_packet,
)
from test_sn_handshake import Timeline, slice_words
from test_sn_mbist import setup

SN_CONFIGS = {"*": ["default", "w8"]}

# cycles by which the core's acknowledge reaches the port late
LAGS = range(7)

# acknowledge inputs pass a two-flop synchronizer
SYNC_EDGES = 2

# starts sent back to back after the stop, enough to outlast the slowest leave
RETRY_CYCLES = 60

INDEX = 0
NODE_ID = NODE_IDS[INDEX]


# =============================================================================
# Core side and model
# =============================================================================

class CoreAck:
    """The core's own acknowledge before the lag, numbered like the env's edges."""

    def __init__(self, net, index):
        self.responder = net.quiesce[index]
        self.values = {}
        cocotb.start_soon(self._run(net, index))

    async def _run(self, net, index):
        clock = net.node_clock(index)
        while True:
            await FallingEdge(clock)
            self.values[net.edge[index]] = self.responder.value

    def rise(self, start):
        """First edge from start at which the core's acknowledge is high."""
        edge = start
        while edge in self.values:
            if self.values[edge]:
                return edge
            edge += 1
        return None


async def follow_idle(net, index):
    """Ends the model's leave or exit at the edge at which the node is idle.

    The model takes starts by its phase, and the starts below come back to
    back, so the phase must end exactly when the node's does. The ports give
    that edge only through the synchronizer, so it is read from the node and
    checked against the ports by the test.
    """
    busy = net.dut.g_node[index].u_node.u_regs.busy
    node = net.nodes[index]
    clock = net.node_clock(index)
    while True:
        await FallingEdge(clock)
        if node.phase in (sm.LEAVE, sm.EXIT) and not int(busy.value):
            node.settle()


# =============================================================================
# Stimulus
# =============================================================================

async def queue_packets(net, index, packets, gaps):
    """Queues packets, gaps[k] idle cycles before packet k, at a falling edge
    with the tester idle. Returns the commit edge of each packet at the node
    and the task that sends them."""
    clock = net.node_clock(index)
    await FallingEdge(clock)
    while net.queue:
        await FallingEdge(clock)
    items, commits = [], []
    for words, gap in zip(packets, gaps):
        items += [(0, 0, 0)] * gap + net.items(words)
        commits.append(net.edge[index] + 1 + index + len(items))
    return commits, cocotb.start_soon(net.send_stream(items))


def statuses(net, output):
    return [words[-1] & 3 for words in net.split_packets(output)]


def taken_start(net, output, commits, label):
    """Commit edge of the start that was taken, after one or more refused."""
    words = statuses(net, output)
    taken = [k for k, status in enumerate(words) if status == sm.STATUS_TAKEN]
    assert words[0] == sm.STATUS_TAKEN, f"{label}: the first start was not taken, status {words[0]}"
    assert words[1] == sm.STATUS_TAKEN, f"{label}: the stop was not taken, status {words[1]}"
    assert words[2] == sm.STATUS_TAKEN | sm.STATUS_REFUSED, f"{label}: the start right after the stop was taken"
    assert len(taken) == 3, f"{label}: {len(taken) - 2} of the starts after the stop were taken"
    return commits[taken[-1]]


# =============================================================================
# Checks at the ports
# =============================================================================

def seen_after(line, commit, gate, label):
    """Edges from the first high sample of the port acknowledge to the edge
    at which the node sees it, from an entry with no stop that closed the
    gate at edge gate."""
    ack = line.rise("quiesce_ack", commit)
    assert ack is not None and gate is not None, f"{label}: the reference entry did not end"
    seen = gate - 1 - ack
    assert seen >= SYNC_EDGES, f"{label}: the acknowledge at edge {ack} was seen at edge {gate - 1}"
    return ack, seen


def gate_edge(line, start):
    """Edge G of an entry from start on: the last free core_clk pulse."""
    stopped = next((e for e in line.edges(start) if not line.value("core_clk", e)), None)
    return None if stopped is None else stopped - 1


def check_left(line, commit, idle, seen, label):
    """The stopped entry: quiesce_req held until the acknowledge is seen, then
    dropped at once, the core never taken, and the node idle again (able to
    take a start) in the cycle after it sees quiesce_ack low. idle is the
    range of edges that the stimulus allows for that edge."""
    end = idle[-1] + 1
    dump = "\n" + line.dump(commit - 1, end + 2)
    request = line.rise("quiesce_req", commit - 1)
    assert request == commit, f"{label}: quiesce_req rose at edge {request}, the start committed at {commit}{dump}"
    ack = line.rise("quiesce_ack", commit)
    assert ack is not None and ack < end, f"{label}: the stopped entry got no acknowledge{dump}"
    drop = line.fall("quiesce_req", commit)
    assert drop == ack + seen, (f"{label}: quiesce_req fell at edge {drop}, the acknowledge at edge {ack} is"
                                f" seen at edge {ack + seen}{dump}")
    ack_low = line.fall("quiesce_ack", drop)
    assert ack_low is not None and ack_low + seen in idle, (
        f"{label}: quiesce_ack fell at edge {ack_low}, so the node is idle after edge {ack_low + seen},"
        f" but the stimulus shows it idle after an edge in {idle[0]} to {idle[-1]}{dump}")
    span = line.edges(commit, end)
    stopped = [e for e in span if not line.value("core_clk", e)]
    assert not stopped, f"{label}: core_clk stopped at edges {stopped[:4]} in a stopped entry{dump}"
    for name in ("scan_mode", "reset_req"):
        high = [e for e in span if line.value(name, e)]
        assert not high, f"{label}: {name} high at edges {high[:4]} in a stopped entry{dump}"
    held = [e for e in span if line.value("mem_en", e) != line.value("func_mem_en", e)]
    assert not held, f"{label}: collars held the memories at edges {held[:4]} in a stopped entry{dump}"


def check_taken_late(line, commit, stop, label):
    """A stop at edge G: the core was taken and the exit runs."""
    dump = "\n" + line.dump(commit - 1, line.last)
    assert gate_edge(line, commit) == stop, f"{label}: the gate did not close at the stop's edge{dump}"
    assert line.rise("reset_req", stop) is not None, f"{label}: no exit after a stop at edge G{dump}"


def check_new_entry(line, core, commit, lag, seen, label, scan=True):
    """The next entry: the clock runs until the node sees the acknowledge
    that the core gives to this entry's own request, then stops."""
    dump = "\n" + line.dump(commit - 1, line.last)
    request = line.rise("quiesce_req", commit - 1)
    assert request == commit, f"{label}: quiesce_req rose at edge {request}, the start committed at {commit}{dump}"
    assert line.value("quiesce_ack", request - 1) == 0, f"{label}: quiesce_ack still high at the new request{dump}"
    assert core.values.get(request) == 0, f"{label}: the core still acknowledged the last request{dump}"
    own = core.rise(request)
    assert own is not None, f"{label}: the core never acknowledged the new request{dump}"
    gate = own + lag + seen + 1
    stopped = [e for e in line.edges(request, gate) if not line.value("core_clk", e)]
    assert not stopped, (f"{label}: core_clk stopped at edges {stopped[:4]}, the core acknowledged at edge"
                         f" {own} and the node sees it at edge {gate - 1}{dump}")
    assert gate_edge(line, request) == gate, f"{label}: the gate did not close at edge {gate}{dump}"
    if scan:
        assert line.rise("scan_mode", request) == gate, f"{label}: scan_mode did not rise at edge {gate}{dump}"


# =============================================================================
# Scan host
# =============================================================================

async def scan_stops(dut, seed, stop_value):
    """A stop at every edge of the scan host's entry that a packet can reach,
    and at edge G, for every lag, each followed at once by a new entry."""
    net = SnNetwork(dut, seed=seed)
    await net.start()
    params = net.node_params[0]
    responder = net.quiesce[INDEX]
    core = CoreAck(net, INDEX)
    cocotb.start_soon(follow_idle(net, INDEX))
    net.functional_traffic(NODE_ID)
    config = scan_ctrl_word(1, MODE_UNLOAD, 2, slice_words(net), 0)
    enable = write_packet(params, NODE_ID, REG_SCAN_CTRL, config)
    stop = write_packet(params, NODE_ID, *stop_value(config))
    retries = -(-RETRY_CYCLES // len(enable))
    responder.rise_delay = len(stop)
    runs = 0
    for lag in LAGS:
        responder.lag = lag
        start = net.ports[INDEX].edges[-1]
        commits, sending = await queue_packets(net, INDEX, [enable], [0])
        await sending
        await net.cycles(lag + len(stop) + 12)
        line = Timeline(net, NODE_ID, start)
        ack, seen = seen_after(line, commits[0], line.rise("scan_mode", commits[0]), f"lag {lag} reference")
        entry = ack + seen - commits[0]
        cocotb.log.info("lag %d: acknowledge seen %d edges after the start", lag, entry)
        await net.write_ok(NODE_ID, REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE)

        for offset in range(len(stop), entry + 2):
            label = f"lag {lag}, stop {offset} edges after the start"
            start = net.ports[INDEX].edges[-1]
            packets = [enable, stop] + [enable] * retries
            gaps = [0, offset - len(stop)] + [0] * retries
            commits, sending = await queue_packets(net, INDEX, packets, gaps)
            output = await sending
            net.check()
            taken = taken_start(net, output, commits, label)
            await net.cycles(lag + len(stop) + seen + 8)
            line = Timeline(net, NODE_ID, start)
            if offset <= entry:
                check_left(line, commits[0], range(taken - len(enable), taken), seen, label)
            else:
                check_taken_late(line, commits[0], commits[1], label)
            check_new_entry(line, core, taken, lag, seen, label)
            await net.write_ok(NODE_ID, REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE)
            runs += 1
    cocotb.log.info("%d stops over lags %d to %d", runs, LAGS[0], LAGS[-1])
    status = await net.read_ok(NODE_ID, REG_STATUS)
    assert not status & STATUS_BUSY, f"BUSY after the last exit, STATUS 0x{status:x}"
    net.functional_traffic(NODE_ID, False)
    net.check()


@cocotb.test()
async def test_disable_every_entry_cycle(dut):
    """A SCAN_CTRL disable at every edge of the entry, then a new entry at once."""
    await scan_stops(dut, 401, lambda config: (REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE))


@cocotb.test()
async def test_abort_every_entry_cycle(dut):
    """An ABORT at every edge of the scan host's entry, then a new entry at once."""
    await scan_stops(dut, 402, lambda config: (REG_COMMAND, CMD_ABORT))


# =============================================================================
# BIST run
# =============================================================================

@cocotb.test()
async def test_bist_abort_every_entry_cycle(dut):
    """An ABORT at every edge of a BIST run's entry, then a new run at once."""
    net, bench = await setup(dut, seed=403)
    params = net.node_params[0]
    responder = net.quiesce[INDEX]
    core = CoreAck(net, INDEX)
    await bench.configure(NODE_ID, 1, mb.CHECKERBOARD)
    for mem in range(bench.num_mems):
        bench.drive_functional(INDEX, mem, 1, False, mem + 1)
    start_words = write_packet(params, NODE_ID, REG_COMMAND, CMD_BIST_START)
    abort = write_packet(params, NODE_ID, REG_COMMAND, CMD_ABORT)
    responder.rise_delay = len(abort)
    runs = 0
    for lag in LAGS:
        responder.lag = lag
        start = net.ports[INDEX].edges[-1]
        commits, sending = await queue_packets(net, INDEX, [start_words], [0])
        await sending
        result = await bench.finish(INDEX)
        assert not result.aborted and result.passed, f"lag {lag}: the reference run failed"
        line = Timeline(net, NODE_ID, start)
        ack, seen = seen_after(line, commits[0], gate_edge(line, commits[0]), f"lag {lag} reference")
        entry = ack + seen - commits[0]
        cocotb.log.info("lag %d: acknowledge seen %d edges after BIST_START", lag, entry)

        for offset in range(len(abort), entry + 2):
            label = f"lag {lag}, ABORT {offset} edges after BIST_START"
            start = net.ports[INDEX].edges[-1]
            packets = [start_words, abort, start_words]
            commits, sending = await queue_packets(net, INDEX, packets, [0, offset - len(abort), 0])
            output = await sending
            net.check()
            words = statuses(net, output)
            assert words == [sm.STATUS_TAKEN, sm.STATUS_TAKEN, sm.STATUS_TAKEN | sm.STATUS_REFUSED], \
                f"{label}: status words {words}"
            result = await bench.finish(INDEX)
            assert result.aborted and result.codes == [mb.NOT_RUN] * bench.num_mems, f"{label}: {result.codes}"
            end = bench.runs[INDEX].end_edge
            restart, sending = await queue_packets(net, INDEX, [start_words], [0])
            await sending
            result = await bench.finish(INDEX)
            assert not result.aborted and result.passed, f"{label}: the run after the stop failed"
            line = Timeline(net, NODE_ID, start)
            if offset <= entry:
                check_left(line, commits[0], range(end, end + 1), seen, label)
            else:
                check_taken_late(line, commits[0], commits[1], label)
            check_new_entry(line, core, restart[0], lag, seen, label, scan=False)
            runs += 1
    cocotb.log.info("%d aborts over lags %d to %d", runs, LAGS[0], LAGS[-1])
    for mem in range(bench.num_mems):
        bench.drive_functional(INDEX, mem, 0)
    await bench.check_registers(INDEX)
    net.check()


# =============================================================================
# A core that never acknowledges
# =============================================================================

@cocotb.test()
async def test_silent_core_holds_entry(dut):
    """A stop cannot end an entry that the core never acknowledges; rst_n does."""
    net, bench = await setup(dut, seed=404)
    responder = net.quiesce[INDEX]
    config = scan_ctrl_word(1, MODE_UNLOAD, 2, slice_words(net), 0)
    starts = [(REG_SCAN_CTRL, config), (REG_COMMAND, CMD_BIST_START), (REG_COMMAND, CMD_APPLY)]
    await bench.configure(NODE_ID, 1)
    for kind in ("disable", "abort"):
        label = f"{kind} with no acknowledge"
        responder.auto = False
        responder.set_ack(0)
        start = net.ports[INDEX].edges[-1]
        if kind == "disable":
            await net.write_ok(NODE_ID, REG_SCAN_CTRL, config, settle=False)
            await net.write_ok(NODE_ID, REG_SCAN_CTRL, config & ~sm.SCAN_ENABLE, settle=False)
            assert await net.read_ok(NODE_ID, REG_SCAN_CTRL) == config & ~sm.SCAN_ENABLE, f"{label}: ENABLE set"
            expected = STATUS_BUSY
        else:
            await bench.start(NODE_ID)
            await net.write_ok(NODE_ID, REG_COMMAND, CMD_ABORT, settle=False)
            expected = STATUS_BUSY | STATUS_BIST_ACTIVE
        await net.cycles(300)
        for reg, value in starts:
            taken, refused = await net.write(NODE_ID, reg, value, settle=False)
            assert taken and refused, f"{label}: start 0x{value:x} to 0x{reg:02x} taken"
        status = await net.read_ok(NODE_ID, REG_STATUS)
        assert status & (STATUS_BUSY | STATUS_BIST_ACTIVE | STATUS_SCAN_READY) == expected, \
            f"{label}: STATUS 0x{status:x}"
        line = Timeline(net, NODE_ID, start)
        request = line.rise("quiesce_req", start)
        assert request is not None, f"{label}: quiesce_req never rose"
        span = line.edges(request)
        assert all(line.value("quiesce_req", e) for e in span), f"{label}: quiesce_req fell without an acknowledge"
        assert all(line.value("core_clk", e) for e in span), f"{label}: core_clk stopped"
        assert not any(line.value("scan_mode", e) or line.value("reset_req", e) for e in span), \
            f"{label}: the core was taken"

        # rst_n ends the entry
        net.drive_rst_n(NODE_ID, 0)
        await net.cycles(6)
        bench.runs[INDEX] = None
        net.drive_rst_n(NODE_ID, 1)
        responder.auto = True
        await net.settle(NODE_ID)
        status = await net.read_ok(NODE_ID, REG_STATUS)
        assert not status & (STATUS_BUSY | STATUS_BIST_ACTIVE), f"{label}: STATUS 0x{status:x} after rst_n"
        await bench.configure(NODE_ID, 1)
    net.check()
