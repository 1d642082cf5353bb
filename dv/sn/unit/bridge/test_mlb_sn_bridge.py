# ============================================================================
# test_mlb_sn_bridge.py : input bridge unit tests
# ============================================================================

import math
import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from bridge_reference import (
    DEPTH,
    Received,
    Sent,
    WriteRules,
    check_marks,
    check_order,
    check_reset,
    match,
)

BUS_WIDTH = int(os.environ.get("MLB_BUS_WIDTH", "16"))

CLK_PERIOD_PS = 3124
SLOW_PERIOD_PS = 5000
SAME_PERIOD_PS = 3124
FAST_PERIOD_PS = 1870
FASTER_PERIOD_PS = 1250
FASTEST_PERIOD_PS = 1000

# ----------------------------------------------------------------------------
# Datasheet figures
# ----------------------------------------------------------------------------
# a word is on the bus after the third clk edge that follows its sampling edge
LATENCY_CLK_EDGES = 3
# sn_in_rst_n takes effect two sn_in_clk edges after the first edge that
# samples the new level
RESET_SYNC_EDGES = 2
# the input takes words again this long after the reset rises
WRITE_REOPEN_IN_CYCLES = 8
WRITE_REOPEN_CLK_CYCLES = 6
READ_REOPEN_IN_CYCLES = 7
READ_REOPEN_CLK_CYCLES = 2
# words from before a reset leave the bus no later than this after it takes effect
WRITE_STOP_CLK_CYCLES = 3


def now():
    return round(get_sim_time("ps"))


class Bridge:
    """Drives both clocks, the input words and the resets, and logs the bus."""

    def __init__(self, dut, in_period, in_offset=0):
        self.dut = dut
        self.in_period = in_period
        self.mask = (1 << BUS_WIDTH) - 1
        self.sent = []
        self.received = []
        self.clk_edges = []
        self.clk_running = True
        self.next_data = 1
        self.next_packet = 0
        self.in_low_edge = None
        self.in_high_edge = None
        self.read_low_edge = None
        self.read_high_edge = None
        dut.sn_in_valid.value = 0
        dut.sn_in_sop.value = 0
        dut.sn_in_data.value = 0
        dut.sn_in_rst_n.value = 0
        dut.rst_n.value = 0
        dut.clk.value = 0
        dut.sn_in_clk.value = 0
        cocotb.start_soon(self._clock(dut.clk, CLK_PERIOD_PS, 0, gated=True))
        cocotb.start_soon(self._clock(dut.sn_in_clk, in_period, in_offset))
        cocotb.start_soon(self._monitor())

    async def _clock(self, signal, period, offset, gated=False):
        if offset:
            await Timer(offset, unit="ps")
        high = period // 2
        while True:
            if self.clk_running or not gated:
                signal.value = 1
            await Timer(high, unit="ps")
            signal.value = 0
            await Timer(period - high, unit="ps")

    async def _monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.clk_edges.append(now())
            if int(self.dut.bus_valid.value):
                self.received.append(
                    Received(
                        time=now(),
                        sop=int(self.dut.bus_sop.value),
                        mark=int(self.dut.bus_mark.value),
                        data=int(self.dut.bus_data.value),
                    )
                )

    # ------------------------------------------------------------------------
    # Input side
    # ------------------------------------------------------------------------
    async def cycle(self, valid=0, sop=0, data=0, packet=-1, position=-1, reset_low=False):
        """Present one input word, or an idle word, at the next sn_in_clk edge."""
        dut = self.dut
        # set at the falling edge, clear of any rising edge of either clock
        await FallingEdge(dut.sn_in_clk)
        dut.sn_in_valid.value = valid
        dut.sn_in_sop.value = sop
        dut.sn_in_data.value = data
        dut.sn_in_rst_n.value = 0 if reset_low else 1
        await RisingEdge(dut.sn_in_clk)
        time = now()
        # idle and out of reset unless the next call says otherwise
        dut.sn_in_valid.value = 0
        dut.sn_in_sop.value = 0
        dut.sn_in_rst_n.value = 1
        if reset_low and self.in_low_edge is None:
            self.in_low_edge = time
        if not reset_low and self.in_low_edge is not None and self.in_high_edge is None:
            self.in_high_edge = time
        if valid:
            self.sent.append(Sent(time, len(self.sent), sop, data, packet, position))

    async def idle(self, cycles, reset_low=False):
        for _ in range(cycles):
            await self.cycle(reset_low=reset_low)

    def new_data(self):
        data = self.next_data & self.mask
        self.next_data += 1
        return data

    def new_packet(self, length):
        packet = self.next_packet
        self.next_packet += 1
        return [(position == 0, self.new_data(), packet, position) for position in range(length)]

    async def send(self, words, gap=0, rng=None, extra_idle=0.0, reset_low=False):
        """Send words with at least gap idle cycles between them, plus random idles."""
        for sop, data, packet, position in words:
            await self.cycle(1, int(sop), data, packet, position, reset_low=reset_low)
            idle = gap
            if rng is not None and rng.random() < extra_idle:
                idle += rng.randint(1, 6)
            await self.idle(idle, reset_low=reset_low)

    # ------------------------------------------------------------------------
    # Clock side
    # ------------------------------------------------------------------------
    async def set_read_reset(self, low):
        """Change rst_n just after a clk edge, as the synchronizer at the top does."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0 if low else 1

    async def read_reset(self, cycles):
        """Pulse rst_n for the given number of clk edges, synchronously to clk."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        self.read_low_edge = now()
        for _ in range(cycles - 1):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.read_high_edge = now()

    async def start(self):
        """Power-up: both resets low for a while, then released."""
        self.dut.rst_n.value = 0
        await self.idle(12, reset_low=True)
        self.in_low_edge = None
        self.in_high_edge = None
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await self.idle(4)
        await self.settle()

    async def settle(self):
        """Wait until the handshake is quiet and the FIFO has drained."""
        await Timer(40 * CLK_PERIOD_PS + 20 * self.in_period, unit="ps")

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------
    def min_gap(self):
        """Idle cycles that keep valid words at least one clk period apart."""
        return max(0, math.ceil(CLK_PERIOD_PS / self.in_period) - 1)

    async def probe(self, in_cycles, clk_cycles):
        """One-word packets, paced, from the next cycle until past the bound.

        Returns the probe words, so a test can find the first that arrived.
        """
        words = []
        end = now() + in_cycles * self.in_period + clk_cycles * CLK_PERIOD_PS
        while now() <= end + 2 * self.in_period:
            word = self.new_packet(1)
            words += word
            await self.send(word, gap=self.min_gap())
        return words

    def reopened(self, probes, release):
        """Input cycles from the release to the first probe that arrived
        after one was dropped, or None if none was dropped."""
        delivered = {word.data for word in self.received}
        sampled = {word.data: word.time for word in self.sent}
        dropped = False
        for _, data, _, _ in probes:
            if data not in delivered:
                dropped = True
            elif dropped:
                return round((sampled[data] - release) / self.in_period, 1)
        return None

    async def random_traffic(self, rng, packets, gap=None, extra_idle=0.3, max_length=9):
        gap = self.min_gap() if gap is None else gap
        for _ in range(packets):
            await self.send(
                self.new_packet(rng.randint(1, max_length)), gap=gap, rng=rng, extra_idle=extra_idle
            )


def report(errors, what):
    assert not errors, f"{what}: " + "; ".join(errors[:6])


def exact(bridge):
    """Every word is delivered in order, unchanged and unmarked."""
    expected = [(word.sop, 0, word.data) for word in bridge.sent]
    seen = [(word.sop, word.mark, word.data) for word in bridge.received]
    if seen != expected:
        for index, (want, got) in enumerate(zip(expected, seen)):
            if want != got:
                return [f"word {index}: expected {want}, got {got}"]
        return [f"{len(expected)} words sent, {len(seen)} delivered"]
    return []


async def paced_run(dut, in_period, in_offset, seed, packets):
    rng = random.Random(seed)
    bridge = Bridge(dut, in_period, in_offset)
    await bridge.start()
    await bridge.random_traffic(rng, packets)
    await bridge.settle()
    report(exact(bridge), f"paced traffic, input period {in_period} ps")
    return bridge


# ============================================================================
# Paced traffic
# ============================================================================
@cocotb.test()
async def test_paced_slow_input(dut):
    """Input clock slower than clk, words back to back: nothing lost."""
    await paced_run(dut, SLOW_PERIOD_PS, 0, 101, 60)


@cocotb.test()
async def test_paced_same_rate(dut):
    """Input clock at the clk rate with another phase, words back to back."""
    await paced_run(dut, SAME_PERIOD_PS, 1100, 102, 60)


@cocotb.test()
async def test_paced_fast_input(dut):
    """Input clock faster than clk, valid words one clk period apart."""
    await paced_run(dut, FAST_PERIOD_PS, 300, 103, 60)


@cocotb.test()
async def test_paced_faster_input(dut):
    """Input clock 2.5 times clk, valid words one clk period apart."""
    await paced_run(dut, FASTER_PERIOD_PS, 500, 104, 60)


@cocotb.test()
async def test_latency(dut):
    """A word into an empty FIFO is on the bus after the third clk edge."""
    rng = random.Random(105)
    bridge = Bridge(dut, SLOW_PERIOD_PS, 700)
    await bridge.start()
    for _ in range(24):
        await bridge.send(bridge.new_packet(1))
        await bridge.idle(rng.randint(6, 12))
    await bridge.settle()
    report(exact(bridge), "latency run")
    errors = []
    for source, word in zip(bridge.sent, bridge.received):
        # clk edges after the sampling edge, up to the one after which the
        # word is on the bus
        edges = [edge for edge in bridge.clk_edges if source.time < edge <= word.time]
        if len(edges) != LATENCY_CLK_EDGES:
            errors.append(f"word {source.index}: on the bus after clk edge {len(edges)}")
    report(errors, "latency")


# ============================================================================
# Overflow
# ============================================================================
async def stalled_overflow(bridge, filler, target_length):
    """Stop clk, send filler words and a target packet, then a last packet.

    While clk is stopped the read side takes nothing, so the FIFO holds
    exactly DEPTH words and the write rules decide every other word.
    """
    rules = WriteRules()
    rules.dropping = False
    expected = []
    written = 0

    await bridge.settle()
    bridge.clk_running = False
    await bridge.idle(2)
    stalled = (
        bridge.new_packet(filler)
        + bridge.new_packet(target_length)
        + bridge.new_packet(2)
    )
    for sop, data, _, _ in stalled:
        taken, mark = rules.take(sop, written < DEPTH)
        if taken:
            written += 1
            expected.append((int(sop), mark, data))
    await bridge.send(stalled)
    await bridge.idle(4)
    bridge.clk_running = True
    await bridge.settle()

    # the FIFO has drained, so the last packet meets room
    last = bridge.new_packet(3)
    for sop, data, _, _ in last:
        taken, mark = rules.take(sop, True)
        if taken:
            expected.append((int(sop), mark, data))
    await bridge.send(last, gap=bridge.min_gap())
    await bridge.settle()
    return expected


@cocotb.test()
async def test_overflow_every_position(dut):
    """A packet meets a full FIFO at each of its words, and on its start."""
    bridge = Bridge(dut, FAST_PERIOD_PS, 200)
    await bridge.start()
    target_length = 7
    expected = []
    # DEPTH - position filler words leave room for exactly position words of
    # the target, so position 0 drops its start of packet, and at the last
    # position the next packet's start meets the full FIFO.
    for position in range(target_length + 1):
        expected += await stalled_overflow(bridge, DEPTH - position, target_length)
    seen = [(word.sop, word.mark, word.data) for word in bridge.received]
    assert seen == expected, (
        f"overflow sequence differs: first mismatch at "
        f"{next((i for i, (a, b) in enumerate(zip(seen, expected)) if a != b), min(len(seen), len(expected)))}, "
        f"{len(seen)} words seen, {len(expected)} expected"
    )


@cocotb.test()
async def test_unpaced_fast_input(dut):
    """Words back to back at 2.5 times clk: packets are cut and marked."""
    rng = random.Random(106)
    bridge = Bridge(dut, FASTER_PERIOD_PS, 400)
    await bridge.start()
    await bridge.random_traffic(rng, 80, gap=0, extra_idle=0.15, max_length=12)
    await bridge.settle()
    await bridge.send(bridge.new_packet(2), gap=bridge.min_gap())
    await bridge.settle()
    matched, errors = match(bridge.sent, bridge.received)
    errors += check_order(matched)
    errors += check_marks(bridge.sent, matched)
    marked = sum(word.mark for _, word in matched)
    assert marked > 0, "the unpaced stream never overflowed, so the test checks nothing"
    report(errors, "unpaced stream")


# ============================================================================
# Resets
# ============================================================================
async def write_reset_run(dut, in_period, offset, seed, mid_packet, length):
    """sn_in_rst_n alone, with words still arriving, and a packet right after."""
    rng = random.Random(seed)
    bridge = Bridge(dut, in_period, offset)
    await bridge.start()
    gap = bridge.min_gap()
    await bridge.random_traffic(rng, 6)
    if mid_packet:
        words = bridge.new_packet(9)
        await bridge.send(words[:4], gap=gap)
        await bridge.send(words[4:], gap=gap, reset_low=True)
        await bridge.idle(max(0, length - 5 * (gap + 1)), reset_low=True)
    else:
        await bridge.idle(length, reset_low=True)
    # one-word packets from the first cycle after the reset rises, then traffic
    probes = await bridge.probe(WRITE_REOPEN_IN_CYCLES, WRITE_REOPEN_CLK_CYCLES)
    await bridge.random_traffic(rng, 8)
    await bridge.settle()

    closed_from = bridge.in_low_edge + RESET_SYNC_EDGES * in_period
    closed_until = bridge.in_high_edge + RESET_SYNC_EDGES * in_period
    stop_after = closed_from + WRITE_STOP_CLK_CYCLES * CLK_PERIOD_PS
    reopen = (
        bridge.in_high_edge
        + WRITE_REOPEN_IN_CYCLES * in_period
        + WRITE_REOPEN_CLK_CYCLES * CLK_PERIOD_PS
    )
    matched, errors = match(bridge.sent, bridge.received)
    errors += check_order(matched)
    errors += check_reset(bridge.sent, matched, closed_from, closed_until, stop_after, reopen)
    errors += [f"marker on word 0x{word.data:x}" for _, word in matched if word.mark]
    dut._log.info(
        f"write reset of {length} cycles: input reopened "
        f"{bridge.reopened(probes, bridge.in_high_edge)} input cycles after the release"
    )
    report(errors, "write-side reset")


async def read_reset_run(dut, in_period, offset, seed, mid_packet, length):
    """rst_n alone, with words arriving, and a packet right after."""
    rng = random.Random(seed)
    bridge = Bridge(dut, in_period, offset)
    await bridge.start()
    gap = bridge.min_gap()
    await bridge.random_traffic(rng, 6)
    if mid_packet:
        # the packet starts before the reset and goes on while it lasts
        words = bridge.new_packet(9)
        await bridge.send(words[:3], gap=gap)
        reset = cocotb.start_soon(bridge.read_reset(length))
        inside = (length * CLK_PERIOD_PS) // ((gap + 1) * in_period)
        await bridge.send(words[3 : 3 + inside], gap=gap)
    else:
        reset = cocotb.start_soon(bridge.read_reset(length))
    await reset
    # one-word packets from the first input cycle after rst_n rises, then traffic
    probes = await bridge.probe(READ_REOPEN_IN_CYCLES, READ_REOPEN_CLK_CYCLES)
    await bridge.random_traffic(rng, 8)
    await bridge.settle()

    closed_from = bridge.read_low_edge
    closed_until = bridge.read_high_edge
    reopen = (
        bridge.read_high_edge
        + READ_REOPEN_IN_CYCLES * in_period
        + READ_REOPEN_CLK_CYCLES * CLK_PERIOD_PS
    )
    matched, errors = match(bridge.sent, bridge.received)
    errors += check_order(matched)
    errors += check_reset(bridge.sent, matched, closed_from, closed_until, closed_from, reopen)
    errors += [f"marker on word 0x{word.data:x}" for _, word in matched if word.mark]
    quiet = [w for w in bridge.received if closed_from <= w.time < closed_until + CLK_PERIOD_PS // 2]
    errors += [f"bus word at {w.time} ps while rst_n was low" for w in quiet]
    dut._log.info(
        f"read reset of {length} cycles: input reopened "
        f"{bridge.reopened(probes, bridge.read_high_edge)} input cycles after the release"
    )
    report(errors, "clk-side reset")


@cocotb.test()
async def test_write_reset_mid_packet(dut):
    await write_reset_run(dut, FAST_PERIOD_PS, 250, 201, True, 20)


@cocotb.test()
async def test_write_reset_idle(dut):
    await write_reset_run(dut, SLOW_PERIOD_PS, 900, 202, False, 12)


@cocotb.test()
async def test_write_reset_mid_packet_slow(dut):
    await write_reset_run(dut, SLOW_PERIOD_PS, 1300, 203, True, 16)


@cocotb.test()
async def test_write_reset_one_cycle(dut):
    """A reset shorter than the clk side's synchronizer is stretched."""
    await write_reset_run(dut, FASTER_PERIOD_PS, 800, 209, False, 1)


@cocotb.test()
async def test_write_reset_fastest_input(dut):
    """Input clock more than three times clk, reset released after an input edge."""
    await write_reset_run(dut, FASTEST_PERIOD_PS, 400, 213, False, 30)


async def packet_after_short_reset(dut, in_period, offset, seed):
    """Packets starting from the edge after sn_in_rst_n is first sampled low.

    Such a packet starts before the input takes words again, so it must
    arrive whole or not at all, also when the reset is only one cycle long.
    """
    rng = random.Random(seed)
    bridge = Bridge(dut, in_period, offset)
    await bridge.start()
    gap = bridge.min_gap()
    errors = []
    trials = 0
    for low_cycles in (1, 2):
        for start in range(1, low_cycles + 3):
            for _ in range(4):
                await bridge.random_traffic(rng, 2)
                await bridge.idle(rng.randint(0, 3))
                words = bridge.new_packet(4)
                cycles = {start + position * (gap + 1): word for position, word in enumerate(words)}
                for cycle in range(max(cycles) + 1):
                    reset_low = cycle < low_cycles
                    if cycle in cycles:
                        sop, data, packet, position = cycles[cycle]
                        await bridge.cycle(1, int(sop), data, packet, position, reset_low=reset_low)
                    else:
                        await bridge.cycle(reset_low=reset_low)
                await bridge.settle()
                after = bridge.new_packet(3)
                await bridge.send(after, gap=gap)
                await bridge.settle()
                delivered = {word.data for word in bridge.received}
                count = sum(data in delivered for _, data, _, _ in words)
                if count not in (0, len(words)):
                    errors.append(
                        f"reset low {low_cycles} cycles from {bridge.in_low_edge} ps, packet from"
                        f" cycle {start}: {count} of {len(words)} words arrived"
                    )
                if not all(data in delivered for _, data, _, _ in after):
                    errors.append(f"packet after the reset from {bridge.in_low_edge} ps lost words")
                bridge.in_low_edge = None
                bridge.in_high_edge = None
                trials += 1
    matched, order_errors = match(bridge.sent, bridge.received)
    errors += order_errors + check_order(matched)
    dut._log.info(f"{trials} packets placed after short input resets")
    report(errors, f"packet after a short input reset, input period {in_period} ps")


@cocotb.test()
async def test_write_reset_packet_not_cut(dut):
    await packet_after_short_reset(dut, 4375, 700, 211)


@cocotb.test()
async def test_write_reset_packet_not_cut_fast(dut):
    await packet_after_short_reset(dut, 1875, 300, 212)


@cocotb.test()
async def test_read_reset_mid_packet(dut):
    await read_reset_run(dut, SLOW_PERIOD_PS, 600, 204, True, 6)


@cocotb.test()
async def test_read_reset_idle(dut):
    await read_reset_run(dut, FAST_PERIOD_PS, 100, 205, False, 10)


@cocotb.test()
async def test_read_reset_mid_packet_fast(dut):
    await read_reset_run(dut, FASTER_PERIOD_PS, 350, 206, True, 8)


@cocotb.test()
async def test_read_reset_one_cycle(dut):
    """A reset shorter than the input side's synchronizer is stretched."""
    await read_reset_run(dut, SLOW_PERIOD_PS, 2100, 210, False, 1)


@cocotb.test()
async def test_read_reset_fastest_input(dut):
    """Input clock more than three times clk, rst_n alone after traffic."""
    await read_reset_run(dut, FASTEST_PERIOD_PS, 600, 214, False, 10)


@cocotb.test()
async def test_short_resets_are_stretched(dut):
    """One-cycle resets of either side empty a full FIFO."""
    for side in ("write", "read"):
        bridge = Bridge(dut, FAST_PERIOD_PS, 150) if side == "write" else bridge
        if side == "write":
            await bridge.start()
        await bridge.settle()
        before = len(bridge.received)
        bridge.clk_running = False
        await bridge.idle(2)
        held = bridge.new_packet(DEPTH)
        await bridge.send(held)
        if side == "write":
            await bridge.idle(1, reset_low=True)
            await bridge.idle(2)
            bridge.clk_running = True
        else:
            # rst_n low at the first clk edge after the stall, for that edge only
            bridge.dut.rst_n.value = 0
            bridge.clk_running = True
            await RisingEdge(bridge.dut.clk)
            bridge.dut.rst_n.value = 1
        await bridge.settle()
        after = bridge.new_packet(3)
        await bridge.send(after, gap=bridge.min_gap())
        await bridge.settle()
        delivered = {word.data for word in bridge.received[before:]}
        held_out = sum(data in delivered for _, data, _, _ in held)
        # The read side may hand out the words it already saw before the
        # request reached it, never the whole FIFO.
        limit = 2 if side == "write" else 0
        assert held_out <= limit, f"{side} reset of one cycle: {held_out} held words delivered"
        assert all(data in delivered for _, data, _, _ in after), f"{side} reset: next packet lost"
        bridge.in_low_edge = None
        bridge.in_high_edge = None


@cocotb.test()
async def test_both_resets(dut):
    """Overlapping resets, released in either order, then traffic."""
    rng = random.Random(207)
    bridge = Bridge(dut, FAST_PERIOD_PS, 450)
    await bridge.start()
    for read_last in (False, True):
        await bridge.random_traffic(rng, 4)
        await bridge.set_read_reset(True)
        await bridge.idle(8, reset_low=True)
        if read_last:
            await bridge.idle(6)
            await bridge.set_read_reset(False)
        else:
            await bridge.set_read_reset(False)
            await bridge.idle(6, reset_low=True)
        await bridge.settle()
        bridge.in_low_edge = None
        bridge.in_high_edge = None
        mark = len(bridge.received)
        words = bridge.new_packet(5)
        await bridge.send(words, gap=bridge.min_gap())
        await bridge.settle()
        tail = [(w.sop, w.mark, w.data) for w in bridge.received[mark:]]
        assert tail == [(int(s), 0, d) for s, d, _, _ in words], (
            f"first packet after both resets: {tail}"
        )
    matched, errors = match(bridge.sent, bridge.received)
    errors += check_order(matched)
    report(errors, "both resets")


@cocotb.test()
async def test_random_resets(dut):
    """Paced random traffic with resets of either side, each checked alone."""
    rng = random.Random(208)
    bridge = Bridge(dut, FAST_PERIOD_PS, 650)
    await bridge.start()
    episodes = []
    for _ in range(10):
        await bridge.random_traffic(rng, rng.randint(1, 4))
        length = rng.randint(1, 12)
        if rng.random() < 0.5:
            bridge.in_low_edge = None
            bridge.in_high_edge = None
            await bridge.idle(length, reset_low=True)
            probes = await bridge.probe(WRITE_REOPEN_IN_CYCLES, WRITE_REOPEN_CLK_CYCLES)
            closed_from = bridge.in_low_edge + RESET_SYNC_EDGES * bridge.in_period
            closed_until = bridge.in_high_edge + RESET_SYNC_EDGES * bridge.in_period
            stop_after = closed_from + WRITE_STOP_CLK_CYCLES * CLK_PERIOD_PS
            release = bridge.in_high_edge
            reopen = (
                release
                + WRITE_REOPEN_IN_CYCLES * bridge.in_period
                + WRITE_REOPEN_CLK_CYCLES * CLK_PERIOD_PS
            )
        else:
            await bridge.read_reset(length)
            probes = await bridge.probe(READ_REOPEN_IN_CYCLES, READ_REOPEN_CLK_CYCLES)
            closed_from = bridge.read_low_edge
            closed_until = bridge.read_high_edge
            stop_after = closed_from
            release = bridge.read_high_edge
            reopen = (
                release
                + READ_REOPEN_IN_CYCLES * bridge.in_period
                + READ_REOPEN_CLK_CYCLES * CLK_PERIOD_PS
            )
        await bridge.random_traffic(rng, rng.randint(1, 4))
        await bridge.settle()
        episodes.append((closed_from, closed_until, stop_after, reopen, now()))
        dut._log.info(
            f"reset of {length} cycles: input reopened "
            f"{bridge.reopened(probes, release)} input cycles after the release"
        )

    matched, errors = match(bridge.sent, bridge.received)
    errors += check_order(matched)
    errors += [f"marker on word 0x{word.data:x}" for _, word in matched if word.mark]
    begin = 0
    for closed_from, closed_until, stop_after, reopen, end in episodes:
        sent = [word for word in bridge.sent if begin <= word.time < end]
        pairs = [(source, word) for source, word in matched if begin <= source.time < end]
        errors += check_reset(sent, pairs, closed_from, closed_until, stop_after, reopen)
        begin = end
    report(errors, "random resets")


# ============================================================================
# Input reset inside the node's handshake
# ============================================================================
# Clock and reset levels of each step of a proof counterexample: sn_in_clk,
# clk, sn_in_rst_n and rst_n. After power-up sn_in_rst_n is sampled low at one
# edge while rst_n is still low, and rst_n rises before that sample has passed
# the input side's reset synchronizer. A clock edge samples the inputs of the
# step before it.
STALE_HOLD_STEPS = [
    (1, 0, 0, 0),
    (0, 1, 0, 0),
    (1, 0, 0, 0),
    (0, 1, 0, 0),
    (1, 1, 0, 0),
    (0, 0, 0, 0),
    (1, 1, 1, 0),
    (0, 0, 1, 0),
    (1, 1, 1, 0),
    (0, 0, 1, 0),
    (1, 1, 1, 0),
    (0, 1, 1, 0),
    (1, 1, 0, 0),
    (0, 0, 0, 0),
    (1, 0, 1, 0),
    (0, 1, 1, 1),
    (1, 0, 1, 1),
    (0, 1, 1, 1),
    (1, 0, 1, 1),
    (0, 1, 1, 1),
    (1, 0, 1, 1),
    (0, 1, 1, 1),
    (1, 0, 1, 1),
    (0, 0, 1, 1),
    (1, 0, 1, 1),
    (0, 1, 1, 1),
    (1, 0, 1, 1),
    (0, 1, 1, 1),
    (1, 0, 1, 1),
    (0, 1, 1, 1),
]
# the sn_in_clk edge that wrote the start of packet the read side then lost
STALE_HOLD_FIRST_WRITE = 28
STEP_PS = 500


@cocotb.test()
async def test_write_reset_inside_node_handshake(dut):
    """Packets after an input reset that ends inside the handshake of rst_n.

    Both clocks are stepped by hand, first with the counterexample's timing
    and then at one rate. The input sends a packet from the edge at which the
    counterexample wrote one, then one-word packets in every cycle and two
    more packets. Every packet must arrive whole or not at all, and every
    packet that starts after the datasheet's bounds for both resets must
    arrive.
    """
    mask = (1 << BUS_WIDTH) - 1
    steps = list(STALE_HOLD_STEPS)
    # one rate after the trace, a clk edge between two sn_in_clk edges
    for index in range(400):
        steps.append((int(index % 4 >= 2), int(index % 4 < 2), 1, 1))

    # input words by the sn_in_clk edge that samples them, counted from the
    # first write of the counterexample
    starts = [(0, 6)] + [(edge, 1) for edge in range(6, 30)] + [(30, 6), (50, 6)]
    packets = {}
    schedule = {}
    for packet, (start, length) in enumerate(starts):
        words = [(packet << 4 | position) & mask for position in range(length)]
        packets[packet] = words
        for position, data in enumerate(words):
            schedule[start + position] = (int(position == 0), data, packet)
    first_edge = STALE_HOLD_FIRST_WRITE
    previous_edge = max(
        index
        for index in range(1, first_edge)
        if steps[index][0] and not steps[index - 1][0]
    )

    received = []
    in_edges = []
    clk_edges = []
    packet_edges = {}
    last = (0, 0, 0, 0)
    edges = 0
    for index, (in_clock, clock, in_reset, reset) in enumerate(steps):
        dut.sn_in_clk.value = in_clock
        dut.clk.value = clock
        time = index * STEP_PS
        await Timer(STEP_PS // 4, unit="ps")
        if in_clock and not last[0]:
            in_edges.append((time, last[2]))
        if clock and not last[1]:
            clk_edges.append((time, last[3]))
            if int(dut.bus_valid.value):
                received.append((int(dut.bus_sop.value), int(dut.bus_data.value)))
        # inputs change after an sn_in_clk edge, for the next one to sample
        if in_clock and not last[0] and index >= previous_edge:
            edges += index >= first_edge
            sop, data, packet = schedule.get(edges, (0, 0, None))
            if sop:
                packet_edges[packet] = edges
            dut.sn_in_valid.value = int(edges in schedule)
            dut.sn_in_sop.value = sop
            dut.sn_in_data.value = data
        elif index == 0:
            dut.sn_in_valid.value = 0
            dut.sn_in_sop.value = 0
            dut.sn_in_data.value = 0
        dut.sn_in_rst_n.value = in_reset
        dut.rst_n.value = reset
        last = (in_clock, clock, in_reset, reset)
        await Timer(STEP_PS - STEP_PS // 4, unit="ps")

    # sn_in_rst_n bound: 8 sn_in_clk and 6 clk cycles after the first sn_in_clk
    # edge that samples it high; rst_n bound: 7 sn_in_clk and 2 clk cycles
    # after the first clk edge that samples it high
    def after(edge_list, start, count):
        return [time for time, _ in edge_list if time > start][count - 1]

    in_release = next(
        time for index, (time, _) in enumerate(in_edges) if all(high for _, high in in_edges[index:])
    )
    node_release = next(time for time, level in clk_edges if level)
    bound = max(
        after(clk_edges, after(in_edges, in_release, WRITE_REOPEN_IN_CYCLES),
              WRITE_REOPEN_CLK_CYCLES),
        after(clk_edges, after(in_edges, node_release, READ_REOPEN_IN_CYCLES),
              READ_REOPEN_CLK_CYCLES),
    )
    first_sampled = [time for time, _ in in_edges if time >= first_edge * STEP_PS]

    errors = []
    owner = {data: packet for packet, words in packets.items() for data in words}
    for packet, words in packets.items():
        got = [data for _, data in received if owner.get(data) == packet]
        if got not in ([], words):
            errors.append(f"packet {packet}: expected {words} or nothing, got {got}")
        start_time = first_sampled[packet_edges[packet]]
        if start_time > bound and not got:
            errors.append(f"packet {packet} sampled at {start_time} ps, after the bound, lost")
    errors += [f"word 0x{data:x} sent by no packet" for _, data in received if data not in owner]
    heads = [data for sop, data in received if sop]
    if heads != sorted(heads):
        errors.append(f"start of packet words out of order: {heads}")
    lost = [packet for packet in packets if packets[packet][0] not in heads]
    dut._log.info(f"bound at {bound} ps, packets lost {lost}")
    report(errors, "input reset inside the node's handshake")
