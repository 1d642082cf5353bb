# ============================================================================
# test_mlb_ls_scan.py : checkpoint and restore tests of the scan unit
# ============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import scan_ref as ref

NUM_CHAINS = int(os.environ.get("MLB_NUM_CHAINS", "8"))
CHAIN_LENGTH = int(os.environ.get("MLB_CHAIN_LENGTH", "512"))
SE_SETTLE = int(os.environ.get("MLB_SE_SETTLE", "4"))
ROUNDS = int(os.environ.get("MLB_ROUNDS", "3"))

CLK_PERIOD_PS = 3124
GEOMETRY = ref.Geometry(NUM_CHAINS, CHAIN_LENGTH, SE_SETTLE)
IDLE_CYCLES = 3
EXHAUSTIVE_BITS = 256


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Operation:
    """What one checkpoint or restore showed at the unit's ports."""

    def __init__(self):
        self.main_scan_in = []
        self.checker_scan_in = []
        self.writes = []
        self.reads = []
        self.write_cycles = []
        self.read_cycles = []
        self.state_diff = None
        self.crc_ok = None
        self.crc = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.geometry = GEOMETRY
        self.ram = dut.u_store.u_ram
        state = self.random_state()
        self.main = ref.Core(self.geometry, state)
        self.checker = ref.Core(self.geometry, state)

    def random_state(self):
        return [self.rng.getrandbits(NUM_CHAINS) for _ in range(CHAIN_LENGTH)]

    def load_state(self, main_state, checker_state=None):
        self.main = ref.Core(self.geometry, main_state)
        self.checker = ref.Core(self.geometry, checker_state if checker_state is not None else main_state)

    def idle_inputs(self):
        dut = self.dut
        for name in ("start", "restore", "commit", "capture", "pulse", "last", "done"):
            getattr(dut, name).value = 0
        dut.main_scan_out.value = self.rng.getrandbits(NUM_CHAINS)
        dut.checker_scan_out.value = self.rng.getrandbits(NUM_CHAINS)

    async def start_clock(self):
        cocotb.start_soon(Clock(self.dut.clk, CLK_PERIOD_PS, unit="ps").start())
        self.dut.rst_n.value = 0
        self.idle_inputs()
        await self.reset()

    async def reset(self, cycles=4):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await self.idle(IDLE_CYCLES)

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.idle_inputs()
        await FallingEdge(self.dut.clk)

    # ------------------------------------------------------------------------
    # Store state
    # ------------------------------------------------------------------------
    def bank_current(self):
        return int(self.dut.bank_current.value)

    def bank_valid(self):
        return int(self.dut.bank_valid.value)

    def stored_crc(self):
        return int(self.dut.stored_crc.value)

    def bank_words(self, bank):
        base = self.geometry.bank_base(bank)
        return [int(self.ram.memory[base + index].value) for index in range(self.geometry.words)]

    async def flip_ram_bit(self, bank, word, bit):
        # a write through VPI lands in the next read-write step
        handle = self.ram.memory[self.geometry.bank_base(bank) + word]
        handle.value = int(handle.value) ^ (1 << bit)
        await self.idle(1)

    def store_snapshot(self):
        bank = self.bank_current()
        return bank, self.bank_valid(), self.stored_crc(), self.bank_words(bank)

    # ------------------------------------------------------------------------
    # One checkpoint or restore
    # ------------------------------------------------------------------------
    async def operation(self, restore, commit=False, stop=None, noisy=False):
        """Drives the sequencer and clock control schedule from the start
        cycle to the decision cycle, or up to cycle stop, and plays both
        cores. With noisy, scan-out is random outside the capture cycles."""
        dut = self.dut
        geometry = self.geometry
        seen = Operation()
        first_capture = geometry.capture_cycle(0)
        last_capture = geometry.capture_cycle(CHAIN_LENGTH - 1)
        done = geometry.done_cycle()
        end = done if stop is None else stop
        shifted = None

        for cycle in range(end + 1):
            await RisingEdge(dut.clk)
            if shifted is not None:
                self.main.shift(shifted[0])
                self.checker.shift(shifted[1])
                shifted = None

            frame_cycle = cycle - first_capture
            in_frames = 0 <= frame_cycle < ref.FRAME_CYCLES * CHAIN_LENGTH
            phase = frame_cycle % ref.FRAME_CYCLES
            capture = in_frames and phase == 0
            pulse = in_frames and phase == 3
            dut.start.value = int(cycle == 0)
            dut.restore.value = int(restore)
            dut.capture.value = int(capture)
            dut.pulse.value = int(pulse)
            dut.last.value = int(last_capture <= cycle < last_capture + ref.FRAME_CYCLES)
            dut.done.value = int(cycle == done)
            dut.commit.value = int(cycle == done and commit)
            if restore or (noisy and not capture):
                dut.main_scan_out.value = self.rng.getrandbits(NUM_CHAINS)
                dut.checker_scan_out.value = self.rng.getrandbits(NUM_CHAINS)
            else:
                dut.main_scan_out.value = self.main.scan_out()
                dut.checker_scan_out.value = self.checker.scan_out()

            await FallingEdge(dut.clk)
            if pulse:
                main_in = int(dut.main_scan_in.value)
                checker_in = int(dut.checker_scan_in.value)
                seen.main_scan_in.append(main_in)
                seen.checker_scan_in.append(checker_in)
                shifted = (main_in, checker_in)
            if int(self.ram.ce.value):
                entry = (int(self.ram.addr.value), int(self.ram.wdata.value))
                if int(self.ram.we.value):
                    seen.writes.append(entry)
                    seen.write_cycles.append(cycle)
                else:
                    seen.reads.append(entry)
                    seen.read_cycles.append(cycle)
            if cycle == done:
                seen.state_diff = int(dut.state_diff.value)
                seen.crc_ok = int(dut.crc_ok.value)
                seen.crc = int(dut.store_crc.value)

        await RisingEdge(dut.clk)
        if shifted is not None:
            self.main.shift(shifted[0])
            self.checker.shift(shifted[1])
        self.idle_inputs()
        await self.idle(IDLE_CYCLES)
        return seen

    # ------------------------------------------------------------------------
    # Checked sequences
    # ------------------------------------------------------------------------
    async def checkpoint(self, commit=True, noisy=False):
        """A full checkpoint checked against the reference. Returns the
        expected words and CRC of the main core's stream."""
        geometry = self.geometry
        main_before = self.main.state()
        checker_before = self.checker.state()
        slices = self.main.stream_slices()
        stream = ref.stream_of_slices(slices, NUM_CHAINS)
        words = ref.words_of_stream(stream, geometry.words)
        crc = ref.crc_of_stream(stream, NUM_CHAINS * CHAIN_LENGTH)
        if not geometry.pad:
            assert crc == ref.crc_of_words(words), "the two CRC references disagree"
        differs = main_before != checker_before
        bank_before, valid_before, crc_before, current_words = self.store_snapshot()
        target = 1 - bank_before

        seen = await self.operation(restore=False, commit=commit, noisy=noisy)

        assert len(seen.main_scan_in) == CHAIN_LENGTH
        assert self.main.state() == main_before, "main core state changed by its own loop"
        assert self.checker.state() == checker_before, "checker core state changed by its own loop"
        assert seen.reads == [], f"checkpoint read the store {len(seen.reads)} times"
        addresses = [address for address, _ in seen.writes]
        expected_addresses = [geometry.bank_base(target) + index for index in range(geometry.words)]
        assert addresses == expected_addresses, f"write addresses {addresses[:8]} against {expected_addresses[:8]}"
        assert seen.write_cycles == geometry.write_cycles(), \
            f"write cycles {seen.write_cycles[-4:]} against {geometry.write_cycles()[-4:]}"
        data = [value for _, value in seen.writes]
        for index, (got, want) in enumerate(zip(data, words)):
            assert got == want, f"word {index} written {got:#010x}, expected {want:#010x}"
        assert self.bank_words(target) == words, "bank contents differ from the packing"
        assert seen.state_diff == int(differs), f"state_diff {seen.state_diff} with differs {differs}"
        assert seen.crc == crc, f"CRC {seen.crc:#010x} at the decision, expected {crc:#010x}"

        if commit:
            assert self.bank_current() == target
            assert self.bank_valid() == 1
            assert self.stored_crc() == crc, f"stored CRC {self.stored_crc():#010x}, expected {crc:#010x}"
        else:
            assert self.store_snapshot() == (bank_before, valid_before, crc_before, current_words), \
                "an uncommitted checkpoint changed the current bank"
        return words, crc

    async def restore(self, words, crc_ok=True):
        """A full restore into scrambled cores, checked against words, the
        expected contents of the current bank."""
        geometry = self.geometry
        bank = self.bank_current()
        expected = ref.slices_of_words(words, NUM_CHAINS, CHAIN_LENGTH)
        self.main = ref.Core(geometry, self.random_state())
        self.checker = ref.Core(geometry, self.random_state())
        snapshot = self.store_snapshot()

        seen = await self.operation(restore=True)

        assert seen.writes == [], f"restore wrote the store {len(seen.writes)} times"
        addresses = [address for address, _ in seen.reads]
        expected_addresses = [geometry.bank_base(bank) + index for index in range(geometry.words)]
        assert addresses == expected_addresses, f"read addresses {addresses[:8]} against {expected_addresses[:8]}"
        assert seen.read_cycles == geometry.read_cycles(), \
            f"read cycles {seen.read_cycles[-4:]} against {geometry.read_cycles()[-4:]}"
        assert len(seen.main_scan_in) == CHAIN_LENGTH
        for shift, want in enumerate(expected):
            assert seen.main_scan_in[shift] == want, \
                f"main scan-in at pulse {shift} {seen.main_scan_in[shift]:#x}, expected {want:#x}"
            assert seen.checker_scan_in[shift] == want, \
                f"checker scan-in at pulse {shift} {seen.checker_scan_in[shift]:#x}, expected {want:#x}"
        restored = list(reversed(expected))
        assert self.main.state() == restored and self.checker.state() == restored
        assert seen.crc_ok == int(crc_ok), f"crc_ok {seen.crc_ok}, expected {int(crc_ok)}"
        assert self.store_snapshot() == snapshot, "restore changed the store"
        return restored


async def new_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start_clock()
    assert bench.bank_valid() == 0 and bench.bank_current() == 0, "banks not invalid after reset"
    return bench


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_checkpoint_packing(dut):
    """Checkpoints of random states: words, addresses, own loops, CRC and
    bank swap, with scan-out held and with scan-out valid only in the
    capture cycle."""
    bench = await new_bench(dut, 1)
    for round_index in range(max(2, ROUNDS)):
        bench.load_state(bench.random_state())
        await bench.checkpoint(noisy=bool(round_index % 2))

    # edge states
    for fill in (0, (1 << NUM_CHAINS) - 1):
        bench.load_state([fill] * CHAIN_LENGTH)
        await bench.checkpoint()


@cocotb.test()
async def test_restore_stream(dut):
    """Restore of the current bank gives both cores exactly the stored
    stream, pad dropped, with the CRC passing."""
    bench = await new_bench(dut, 2)
    older = bench.random_state()
    newer = bench.random_state()
    bench.load_state(older)
    older_words, _ = await bench.checkpoint()
    bench.load_state(newer)
    newer_words, _ = await bench.checkpoint()

    restored = await bench.restore(newer_words)
    assert restored == newer
    restored = await bench.restore(newer_words)
    assert restored == newer

    # the older bank is written next and the restore follows the swap
    bench.load_state(older)
    await bench.checkpoint()
    restored = await bench.restore(older_words)
    assert restored == older


@cocotb.test()
async def test_state_difference(dut):
    """One differing bit anywhere in the stream sets state_diff, and the
    uncommitted checkpoint leaves the current bank and CRC as they were."""
    bench = await new_bench(dut, 3)
    base = bench.random_state()
    bench.load_state(base)
    base_words, _ = await bench.checkpoint()

    # Small builds try every bit. Large ones try the corners, the word
    # edges, one random shift per chain and a few random bits.
    stream_bits = NUM_CHAINS * CHAIN_LENGTH
    if stream_bits <= EXHAUSTIVE_BITS:
        bits = list(range(stream_bits))
    else:
        bits = [0, NUM_CHAINS - 1, 31, 32, stream_bits - NUM_CHAINS, stream_bits - 1]
        bits += [bench.rng.randrange(CHAIN_LENGTH) * NUM_CHAINS + chain for chain in range(NUM_CHAINS)]
        bits += [bench.rng.randrange(stream_bits) for _ in range(ROUNDS)]
    positions = [divmod(bit, NUM_CHAINS) for bit in bits]
    for index, (shift, chain) in enumerate(positions):
        checker_state = list(base)
        # slice k of the stream is cell L - 1 - k
        checker_state[CHAIN_LENGTH - 1 - shift] ^= 1 << chain
        bench.load_state(base, checker_state)
        await bench.checkpoint(commit=False, noisy=bool(index % 2))

    # a clean checkpoint after a difference reports none
    bench.load_state(base)
    await bench.checkpoint(commit=False)
    restored = await bench.restore(base_words)
    assert restored == base


@cocotb.test()
async def test_corrupted_bank(dut):
    """A flipped stream bit of the current bank fails the CRC. A flipped
    pad bit or a flip in the other bank does not matter."""
    bench = await new_bench(dut, 4)
    bench.load_state(bench.random_state())
    await bench.checkpoint()
    bench.load_state(bench.random_state())
    words, _ = await bench.checkpoint()
    geometry = bench.geometry
    current = bench.bank_current()

    flips = [(0, 0), (geometry.words - 1, 31 - geometry.pad)]
    flips.append((bench.rng.randrange(geometry.words), bench.rng.randrange(32 - geometry.pad)))
    for word, bit in flips:
        await bench.flip_ram_bit(current, word, bit)
        corrupted = list(words)
        corrupted[word] ^= 1 << bit
        await bench.restore(corrupted, crc_ok=False)
        await bench.flip_ram_bit(current, word, bit)

    # the pad is dropped by the restore and left out of the CRC
    if geometry.pad:
        for bit in (31, 32 - geometry.pad):
            await bench.flip_ram_bit(current, geometry.words - 1, bit)
            padded = list(words)
            padded[-1] ^= 1 << bit
            await bench.restore(padded)
            await bench.flip_ram_bit(current, geometry.words - 1, bit)

    await bench.flip_ram_bit(1 - current, bench.rng.randrange(geometry.words), bench.rng.randrange(32))
    await bench.restore(words)


@cocotb.test()
async def test_cut_short(dut):
    """Checkpoints stopped at any point, then a reset in mid-checkpoint,
    leave the current bank, its valid bit and the stored CRC alone."""
    bench = await new_bench(dut, 5)
    geometry = bench.geometry
    state = bench.random_state()
    bench.load_state(state)
    words, _ = await bench.checkpoint()
    snapshot = bench.store_snapshot()

    done = geometry.done_cycle()
    stops = [0, geometry.settle, geometry.pulse_cycle(0), geometry.capture_cycle(CHAIN_LENGTH // 2) + 1,
             geometry.pulse_cycle(CHAIN_LENGTH - 1), done - 1, bench.rng.randrange(done)]
    for stop in stops:
        bench.load_state(bench.random_state())
        await bench.operation(restore=False, stop=stop)
        assert bench.store_snapshot() == snapshot, f"checkpoint stopped at cycle {stop} changed the store"

        # The sequencer starts a shift only after the previous one's decision
        # cycle, so the bench waits out the stopped one as well.
        await bench.idle(done - stop)
        assert bench.store_snapshot() == snapshot, f"checkpoint stopped at cycle {stop} changed the store"

    restored = await bench.restore(words)
    assert restored == state

    # a full checkpoint still works after the stopped ones
    bench.load_state(bench.random_state())
    await bench.checkpoint()

    bench.load_state(bench.random_state())
    await bench.operation(restore=False, stop=geometry.capture_cycle(CHAIN_LENGTH // 2))
    await bench.reset()
    assert bench.bank_valid() == 0 and bench.bank_current() == 0, "banks valid after a reset"
    bench.load_state(bench.random_state())
    await bench.checkpoint()
