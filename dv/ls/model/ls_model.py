# =============================================================================
# ls_model.py : cycle model of the lockstep subsystem ports
# =============================================================================

from collections import deque

__all__ = [
    "INPUT_PORTS", "OUTPUT_PORTS", "STATE_CODES", "STATE_NAMES", "LsModel", "crc32_bits", "crc32_words",
    "derived_constants",
]


# =============================================================================
# Constants
# =============================================================================

ID_VALUE             = 0x4D4C5301

REG_ID               = 0x00
REG_CONFIG           = 0x04
REG_CTRL             = 0x08
REG_CKPT_INTERVAL    = 0x0C
REG_QUIESCE_TIMEOUT  = 0x10
REG_RECOVERY_TIMEOUT = 0x14
REG_COMMAND          = 0x18
REG_STATUS           = 0x1C
REG_EVENTS           = 0x20
REG_FIRST_MISMATCH   = 0x24
REG_SELFTEST_RESULT  = 0x28
REG_CKPT_COUNT       = 0x2C
REG_ROLLBACK_COUNT   = 0x30
REG_MISMATCH_COUNT   = 0x34
REG_LAST             = REG_MISMATCH_COUNT

READ_ONLY            = (REG_ID, REG_CONFIG, REG_STATUS, REG_SELFTEST_RESULT, REG_CKPT_COUNT,
                        REG_ROLLBACK_COUNT, REG_MISMATCH_COUNT)
CONFIG_WRITES        = (REG_CTRL, REG_CKPT_INTERVAL, REG_QUIESCE_TIMEOUT, REG_RECOVERY_TIMEOUT)

CMD_CKPT             = 1 << 0
CMD_SELFTEST         = 1 << 1
CMD_INJECT           = 1 << 2
CMD_CLEAR            = 1 << 3

EV_CKPT_DONE         = 1 << 0
EV_CKPT_DIFF         = 1 << 1
EV_CKPT_LATE         = 1 << 2
EV_ROLLBACK_DONE     = 1 << 3
EV_SELFTEST_FAIL     = 1 << 4
EV_FATAL             = 1 << 5
EV_ALL               = 0x3F

CAUSE_NONE           = 0
CAUSE_LIMIT          = 1
CAUSE_TIMEOUT        = 2
CAUSE_CRC            = 3

CTRL_RESET           = 0x00000001
TIMEOUT_RESET        = 0x000003FF
TIMER_MAX            = (1 << 24) - 1
COUNT_MAX            = 0xFFFF
ROLLBACKS_MAX        = 15
CORE_RESET_CYCLES    = 4

CRC_POLY             = 0xEDB88320
CRC_INIT             = 0xFFFFFFFF

STATE_CODES = {
    "RUN":           0,
    "CKPT_QUIESCE":  1,
    "CKPT_STOP":     2,
    "CKPT_SHIFT":    3,
    "RB_WAIT_LOW":   4,
    "RB_WAIT_HIGH":  5,
    "RB_RESTORE":    6,
    "RB_CORE_RESET": 7,
    "RB_RELEASE":    8,
    "FATAL":         15,
}
STATE_NAMES = {code: name for name, code in STATE_CODES.items()}

COMPARED_STATES = ("RUN", "CKPT_QUIESCE", "CKPT_STOP")
CONFIG_STATES   = ("RUN", "FATAL")

INPUT_PORTS = (
    "rst_n", "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "soc_in", "recovery_ack",
    "main_out", "main_quiesce_ack", "main_scan_out", "checker_out", "checker_quiesce_ack", "checker_scan_out",
)

OUTPUT_PORTS = (
    "prdata", "pready", "pslverr", "irq", "soc_out", "recovery_req", "fault_event", "alarm_p", "alarm_n",
    "main_clock_enable", "main_rst_n", "main_in", "main_quiesce_req", "main_scan_en", "main_scan_in",
    "checker_clock_enable", "checker_rst_n", "checker_in", "checker_quiesce_req", "checker_scan_en",
    "checker_scan_in",
)

# outputs that come from the subsystem's flops, open in the first cycle of the power-on reset
REGISTERED_PORTS = (
    "prdata", "soc_out", "recovery_req", "fault_event", "alarm_p", "alarm_n", "main_clock_enable",
    "main_rst_n", "main_quiesce_req", "main_scan_en", "main_scan_in", "checker_clock_enable", "checker_rst_n",
    "checker_quiesce_req", "checker_scan_en", "checker_scan_in",
)


# =============================================================================
# CRC and derived constants
# =============================================================================

def crc32_bits(bits, crc=CRC_INIT):
    for bit in bits:
        crc = (crc >> 1) ^ CRC_POLY if (crc ^ bit) & 1 else crc >> 1
    return crc


def crc32_words(words, crc=CRC_INIT):
    for word in words:
        crc = crc32_bits(((word >> i) & 1 for i in range(32)), crc)
    return crc


def derived_constants(num_chains, chain_length, se_settle):
    words = -(-chain_length * num_chains // 32) if num_chains else 0
    addr_bits = (words - 1).bit_length() if words > 1 else 0
    rate = max(1, num_chains // 4)
    pad = words * 32 - chain_length * num_chains
    post = max(se_settle, 2)
    return {"WORDS": words, "AW": addr_bits, "R": rate, "PAD": pad, "POST": post}


def popcount(value):
    return bin(value).count("1")


# =============================================================================
# Model
# =============================================================================

class _Cycle:
    """Values of one clk cycle, shared by outputs() and step()."""

    __slots__ = (
        "in_reset", "first_reset", "outputs", "run_enable", "checker_run_enable", "compare_on", "group_next",
        "event", "access", "refused", "write", "address", "command", "group_field", "known", "isolate",
    )


class LsModel:

    def __init__(self, num_inputs=64, num_outputs=64, safe_out=0, delay=2, compare_groups=8, num_chains=8,
                 chain_length=512, se_settle=4):
        if not 1 <= delay <= 3:
            raise ValueError("delay must be 1 to 3")
        if not 1 <= compare_groups <= 16 or num_outputs < compare_groups:
            raise ValueError("compare_groups must be 1 to 16 and at most num_outputs")
        if num_chains not in (0, 1, 2, 4, 8, 16, 32, 64):
            raise ValueError("num_chains must be 0 or a power of two up to 64")
        if not 2 <= chain_length <= 1024 or not 1 <= se_settle <= 15:
            raise ValueError("chain_length or se_settle out of range")

        self.num_inputs = num_inputs
        self.num_outputs = num_outputs
        self.safe_out = safe_out & ((1 << num_outputs) - 1)
        self.delay = delay
        self.groups = compare_groups
        self.num_chains = num_chains
        self.chain_length = chain_length
        self.se_settle = se_settle

        constants = derived_constants(num_chains, chain_length, se_settle)
        self.words = constants["WORDS"]
        self.addr_bits = constants["AW"]
        self.crc_rate = constants["R"]
        self.pad = constants["PAD"]
        self.post = constants["POST"]
        self.shift_cycles = se_settle + 4 * chain_length
        self.decide_cycle = self.shift_cycles + self.post

        # compare groups
        self.group_masks = []
        self.group_lowest = []
        for group in range(compare_groups):
            low = group * num_outputs // compare_groups
            high = (group + 1) * num_outputs // compare_groups
            self.group_masks.append((1 << high) - (1 << low))
            self.group_lowest.append(1 << low)
        self.all_groups = (1 << compare_groups) - 1
        self.output_mask = (1 << num_outputs) - 1
        self.chain_mask = (1 << num_chains) - 1 if num_chains else 0
        self.config_value = (delay | (compare_groups - 1) << 4 | num_chains << 8 | chain_length << 16
                             | se_settle << 28)

        # unknown until the first reset
        self.sync = [None, None]
        self.known = False
        self.after_reset = False
        self.stagger = deque([None] * delay, maxlen=delay)
        self.output_line = deque([None] * delay, maxlen=delay)
        self.banks = [[None] * self.words for _ in range(2)]
        self.cycle = 0
        self._reset_registers()
        self.known = False

    # -------------------------------------------------------------------------
    # Reset values
    # -------------------------------------------------------------------------
    def _reset_registers(self):
        self._state = "RUN"
        self.timer = 0
        self.pending = False
        self.rollback_limit = CTRL_RESET & 0xF
        self.irq_enable = 0
        self.interval = 0
        self.quiesce_timeout = TIMEOUT_RESET
        self.recovery_timeout = TIMEOUT_RESET
        self.events = 0
        self.first_mismatch = 0
        self.selftest_result = 0
        self.ckpt_count = 0
        self.rollback_count = 0
        self.mismatch_count = 0
        self.rollbacks = 0
        self.current_bank = 0
        self.bank_valid = False
        self.stored_crc = CRC_INIT
        self.fatal_cause = CAUSE_NONE
        self.group_reg = 0

        self.selftest_busy = False
        self.selftest_step = 0
        self.selftest_bits = 0
        self.inject_group = None

        self.window = None
        self.hold = self.safe_out
        self.fault_pulse = False

        self.phase = 0
        self.wait_count = 0
        self.ack_seen = False
        self.late_done = False
        self.state_differs = False
        self.main_samples = []
        self.checker_samples = []
        self.write_bits = []
        self.write_bank = 1
        self.write_count = 0
        self.restore_words = None

    # -------------------------------------------------------------------------
    # Read-only views
    # -------------------------------------------------------------------------
    @property
    def state(self):
        return self._state

    @property
    def state_code(self):
        return STATE_CODES[self._state]

    def bank_words(self, bank):
        return list(self.banks[bank])

    def bank_stream(self, bank):
        """Bits of a bank in stream order, pad dropped."""
        return self._stream_bits(self.banks[bank])

    def _stream_bits(self, words):
        bits = []
        for word in words:
            bits.extend((word >> i) & 1 for i in range(32))
        return bits[:self.num_chains * self.chain_length]

    def flip_store_bit(self, address, bit):
        """Mirror of a bit flip in the RAM at a word address of the one-port RAM."""
        bank = address >> self.addr_bits
        word = address & ((1 << self.addr_bits) - 1)
        if bank < 2 and word < self.words and self.banks[bank][word] is not None:
            self.banks[bank][word] ^= 1 << bit

    # -------------------------------------------------------------------------
    # Moore values of the main side
    # -------------------------------------------------------------------------
    def _run_enable(self):
        state = self._state
        if state == "FATAL":
            return 1
        return 1 if state in ("RUN", "CKPT_QUIESCE", "RB_CORE_RESET") else 0

    def _main_reset_n(self):
        state = self._state
        if state == "RUN":
            return 0 if self.after_reset else 1
        if state == "FATAL":
            return 0
        return 0 if state == "RB_CORE_RESET" else 1

    def _isolate(self):
        state = self._state
        if state == "RUN":
            return 1 if self.after_reset else 0
        if state == "CKPT_QUIESCE":
            return 0
        if state == "CKPT_STOP":
            return 0 if self.phase == 0 else 1
        return 1

    def _shifting(self):
        return self._state in ("CKPT_SHIFT", "RB_RESTORE")

    def _scan_enable(self):
        return 1 if self._shifting() and self.phase < self.shift_cycles else 0

    def _pulse_index(self):
        if not self._shifting():
            return None
        offset = self.phase - self.se_settle - 3
        if offset >= 0 and offset % 4 == 0 and offset // 4 < self.chain_length:
            return offset // 4
        return None

    def _sample_index(self):
        if self._state != "CKPT_SHIFT":
            return None
        offset = self.phase - self.se_settle
        if offset >= 0 and offset % 4 == 0 and offset // 4 < self.chain_length:
            return offset // 4
        return None

    def _window_open(self, run_enable):
        # run-enabled cycles since the resume, the current one included
        return self.window is None or self.window + run_enable >= self.delay + 1

    def _selftest_flip_group(self):
        if self.selftest_busy and self.selftest_step < self.groups:
            return self.selftest_step
        return None

    def _selftest_seen_mask(self):
        if self.selftest_busy and 1 <= self.selftest_step <= self.groups:
            return 1 << (self.selftest_step - 1)
        return 0

    def _restore_bits(self, shift):
        first = shift * self.num_chains
        value = 0
        for chain in range(self.num_chains):
            index = first + chain
            word = self.restore_words[index // 32]
            if word is None:
                return None
            value |= ((word >> (index % 32)) & 1) << chain
        return value

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def _evaluate(self, ins):
        cycle = _Cycle()
        out = dict.fromkeys(OUTPUT_PORTS)
        cycle.outputs = out
        out["main_in"] = ins["soc_in"]
        oldest = self.stagger[0]
        if oldest is not None:
            out["checker_in"] = oldest[3]

        cycle.event = False
        cycle.access = False
        cycle.refused = False
        cycle.group_next = 0
        cycle.compare_on = False
        cycle.run_enable = None
        cycle.checker_run_enable = None
        cycle.known = False

        reset_sync = self.sync[1]
        if reset_sync is None:
            cycle.in_reset = None
            cycle.first_reset = False
            return cycle
        cycle.in_reset = reset_sync == 0
        cycle.first_reset = cycle.in_reset and not self.after_reset
        out["pready"] = 0 if cycle.in_reset else 1
        if cycle.in_reset:
            out["pslverr"] = 0
        if not self.known and not cycle.in_reset:
            return cycle

        # main side and stagger line
        state = self._state
        run_enable = self._run_enable()
        main_reset_n = self._main_reset_n()
        quiesce_req = 1 if state in ("CKPT_QUIESCE", "CKPT_STOP", "CKPT_SHIFT") else 0
        isolate = self._isolate()
        scan_enable = self._scan_enable() if self.num_chains else 0
        pulse = self._pulse_index() if self.num_chains else None
        cycle.run_enable = run_enable
        cycle.isolate = isolate

        checker_run, checker_reset_n, checker_quiesce = (None, None, None)
        if oldest is not None:
            checker_run, checker_reset_n, checker_quiesce = oldest[0], oldest[1], oldest[2]
        cycle.checker_run_enable = checker_run

        out["main_rst_n"] = main_reset_n
        out["main_quiesce_req"] = quiesce_req
        out["main_scan_en"] = scan_enable
        out["checker_scan_en"] = scan_enable
        out["checker_rst_n"] = checker_reset_n
        out["checker_quiesce_req"] = checker_quiesce
        out["main_clock_enable"] = 1 if pulse is not None else run_enable
        out["checker_clock_enable"] = 1 if pulse is not None else checker_run
        out["recovery_req"] = 1 if state in ("RB_WAIT_HIGH", "RB_RESTORE", "RB_CORE_RESET") else 0
        out["fault_event"] = 1 if self.fault_pulse else 0
        out["alarm_p"] = 1 if state == "FATAL" else 0
        out["alarm_n"] = 0 if state == "FATAL" else 1
        out["irq"] = 1 if self.events & self.irq_enable else 0
        out["soc_out"] = self.hold if isolate else ins["main_out"]

        # scan-in
        if self.num_chains == 0:
            out["main_scan_in"] = 0
            out["checker_scan_in"] = 0
        elif pulse is not None:
            if state == "CKPT_SHIFT":
                out["main_scan_in"] = self.main_samples[pulse]
                out["checker_scan_in"] = self.checker_samples[pulse]
            else:
                bits = self._restore_bits(pulse)
                out["main_scan_in"] = bits
                out["checker_scan_in"] = bits

        # The first reset cycle shows what the flops loaded before the reset reached them, which is
        # unknown only before the first reset. No transfer completes in it, so pslverr is left open.
        if cycle.in_reset:
            out["irq"] = 0
            out["pslverr"] = None if cycle.first_reset else 0
            if cycle.first_reset and not self.known:
                cycle.run_enable = None
                for name in REGISTERED_PORTS:
                    out[name] = None
            cycle.known = True
            return cycle

        # compare
        compare_state = state in ("RUN", "CKPT_QUIESCE") or (state == "CKPT_STOP" and self.phase <= self.delay)
        delayed = self.output_line[0]
        compare_on = compare_state and self._window_open(run_enable)
        if compare_on and (checker_reset_n is None or delayed is None):
            return cycle
        compare_on = compare_on and bool(checker_reset_n)
        cycle.compare_on = compare_on
        cycle.known = True
        if compare_on:
            flips = 0
            flip_group = self._selftest_flip_group()
            if flip_group is not None:
                flips |= self.group_lowest[flip_group]
            if self.inject_group is not None:
                flips |= self.group_lowest[self.inject_group]
            difference = (delayed[0] ^ ins["checker_out"] ^ flips) & self.output_mask
            group_next = 0
            for group, mask in enumerate(self.group_masks):
                if difference & mask:
                    group_next |= 1 << group
            if (delayed[1] ^ ins["checker_quiesce_ack"]) & 1:
                group_next |= 1 << (self.groups - 1)
            cycle.group_next = group_next
        cycle.event = state in COMPARED_STATES and bool(self.group_reg & ~self._selftest_seen_mask())

        # APB access phase
        if ins["psel"] and ins["penable"]:
            cycle.access = True
            address = ins["paddr"] & 0xFF
            write = bool(ins["pwrite"])
            cycle.address = address
            cycle.write = write
            cycle.command = 0
            cycle.group_field = (ins["pwdata"] >> 8) & 0xF
            refused = address % 4 != 0 or address > REG_LAST
            if not refused and write:
                if address in READ_ONLY:
                    refused = True
                elif address in CONFIG_WRITES and state not in CONFIG_STATES:
                    refused = True
                elif ins["pstrb"] & 0xF != 0xF:
                    refused = True
                elif address == REG_COMMAND:
                    refused = not self._command_allowed(ins["pwdata"], compare_on)
                    if not refused:
                        cycle.command = ins["pwdata"] & 0xF
            cycle.refused = refused
            out["pslverr"] = 1 if refused else 0
            if not write and not refused:
                out["prdata"] = self._read(address, compare_on)
        return cycle

    def _command_allowed(self, data, compare_on):
        command = data & 0xF
        if popcount(command) != 1:
            return False
        running = self._state == "RUN"
        if command == CMD_CKPT:
            return running and self.num_chains != 0
        if command == CMD_CLEAR:
            return running
        allowed = running and compare_on and not self.selftest_busy
        if command == CMD_INJECT:
            allowed = allowed and ((data >> 8) & 0xF) < self.groups
        return allowed

    def _read(self, address, compare_on):
        if address == REG_ID:
            return ID_VALUE
        if address == REG_CONFIG:
            return self.config_value
        if address == REG_CTRL:
            return self.rollback_limit | self.irq_enable << 8
        if address == REG_CKPT_INTERVAL:
            return self.interval if self.num_chains else 0
        if address == REG_QUIESCE_TIMEOUT:
            return self.quiesce_timeout
        if address == REG_RECOVERY_TIMEOUT:
            return self.recovery_timeout
        if address == REG_COMMAND:
            return 0
        if address == REG_STATUS:
            return self.status(compare_on)
        if address == REG_EVENTS:
            return self.events
        if address == REG_FIRST_MISMATCH:
            return self.first_mismatch
        if address == REG_SELFTEST_RESULT:
            return self.selftest_result
        if address == REG_CKPT_COUNT:
            return self.ckpt_count
        if address == REG_ROLLBACK_COUNT:
            return self.rollback_count
        return self.mismatch_count

    def status(self, compare_on=False):
        return (self.state_code | int(self.bank_valid) << 4 | self.current_bank << 5 | self.fatal_cause << 8
                | int(self.selftest_busy) << 12 | int(self.pending) << 13 | int(bool(compare_on)) << 14
                | self.rollbacks << 16)

    # -------------------------------------------------------------------------
    # Public cycle interface
    # -------------------------------------------------------------------------
    def outputs(self, ins):
        return dict(self._evaluate(ins).outputs)

    def compare_on(self, ins):
        return self._evaluate(ins).compare_on

    def mismatch_event(self, ins):
        return self._evaluate(ins).event

    def step(self, ins):
        cycle = self._evaluate(ins)
        out = cycle.outputs
        self.cycle += 1

        # lines advance in every state
        self.stagger.append((cycle.run_enable, out["main_rst_n"], out["main_quiesce_req"], ins["soc_in"]))
        self.output_line.append((ins["main_out"], ins["main_quiesce_ack"]))
        self.sync = [ins["rst_n"] & 1, self.sync[0]]

        if cycle.in_reset:
            self._reset_registers()
            self.known = True
            self.after_reset = True
            return
        self.after_reset = False
        if not self.known or not cycle.known:
            self.known = False
            return
        self._advance(ins, cycle)

    # -------------------------------------------------------------------------
    # Register and sequence update
    # -------------------------------------------------------------------------
    def _advance(self, ins, cycle):
        state = self._state
        event = cycle.event
        set_events = 0
        clear_events = 0
        clear_first = 0
        command = 0

        # register writes
        if cycle.access and cycle.write and not cycle.refused:
            data = ins["pwdata"] & 0xFFFFFFFF
            address = cycle.address
            if address == REG_CTRL:
                self.rollback_limit = data & 0xF
                self.irq_enable = (data >> 8) & 0x3F
            elif address == REG_CKPT_INTERVAL:
                if self.num_chains:
                    self.interval = data & TIMER_MAX
            elif address == REG_QUIESCE_TIMEOUT:
                self.quiesce_timeout = data & 0xFFFF
            elif address == REG_RECOVERY_TIMEOUT:
                self.recovery_timeout = data & 0xFFFF
            elif address == REG_EVENTS:
                clear_events = data & EV_ALL
            elif address == REG_FIRST_MISMATCH:
                clear_first = data & self.all_groups
            elif address == REG_COMMAND and not event:
                command = cycle.command

        # self-test progress, before the entry can drop it
        selftest_load = None
        if self.selftest_busy and 1 <= self.selftest_step <= self.groups:
            seen = self.selftest_step - 1
            self.selftest_bits |= self.group_reg & (1 << seen)
            if self.selftest_step == self.groups:
                selftest_load = self.selftest_bits

        main_run = cycle.run_enable
        if self.window is not None and main_run and self.window < self.delay + 1:
            self.window += 1

        entry = False
        fatal_entry = False
        next_state = state
        self.fault_pulse = False
        self.inject_group = None

        if state == "RUN":
            due = self.interval != 0 and self.timer >= self.interval
            if event:
                entry = True
            else:
                start = ((due or self.pending) and not (ins["main_quiesce_ack"] & 1) and not self.selftest_busy
                         and command != CMD_SELFTEST and self.num_chains != 0)
                if start:
                    next_state = "CKPT_QUIESCE"
                    self.pending = False
                    self.phase = 0
                    self.late_done = False
                elif command == CMD_CKPT:
                    self.pending = True
                self.timer = min(self.timer + 1, TIMER_MAX)
                if command == CMD_CLEAR:
                    self.rollbacks = 0
                if command == CMD_INJECT:
                    self.inject_group = cycle.group_field
                if command == CMD_SELFTEST:
                    self.selftest_busy = True
                    self.selftest_step = -1
                    self.selftest_bits = 0

        elif state == "CKPT_QUIESCE":
            if not (ins["main_quiesce_ack"] & 1) and not self.late_done and self.phase == self.quiesce_timeout:
                set_events |= EV_CKPT_LATE
                self.late_done = True
            if event:
                entry = True
            elif ins["main_quiesce_ack"] & 1:
                next_state = "CKPT_STOP"
                self.phase = 0
            else:
                self.phase += 1

        elif state == "CKPT_STOP":
            if event:
                entry = True
            elif self.phase == self.delay + 1:
                next_state = "CKPT_SHIFT"
                self.phase = 0
                self.state_differs = False
                self.main_samples = []
                self.checker_samples = []
                self.write_bits = []
                self.write_count = 0
                self.write_bank = 1 - self.current_bank
            else:
                self.phase += 1

        elif state == "CKPT_SHIFT":
            sample = self._sample_index()
            if sample is not None:
                main_bits = ins["main_scan_out"] & self.chain_mask
                checker_bits = ins["checker_scan_out"] & self.chain_mask
                self.main_samples.append(main_bits)
                self.checker_samples.append(checker_bits)
                if main_bits != checker_bits:
                    self.state_differs = True
                self._store_bits(main_bits, sample == self.chain_length - 1)
            if self.phase == self.decide_cycle:
                if self.state_differs:
                    entry = True
                    set_events |= EV_CKPT_DIFF
                else:
                    self.current_bank = self.write_bank
                    self.bank_valid = True
                    self.stored_crc = crc32_bits(self.bank_stream(self.write_bank))
                    self.ckpt_count = min(self.ckpt_count + 1, COUNT_MAX)
                    self.rollbacks = 0
                    set_events |= EV_CKPT_DONE
                    next_state = "RUN"
                    self._resume()
            else:
                self.phase += 1

        elif state == "RB_WAIT_LOW":
            if not (ins["recovery_ack"] & 1):
                next_state = "RB_WAIT_HIGH"
                self.wait_count = 0
                self.ack_seen = False
            elif self.wait_count == self.recovery_timeout:
                next_state, fatal_entry = "FATAL", True
                self.fatal_cause = CAUSE_TIMEOUT
            else:
                self.wait_count += 1

        elif state == "RB_WAIT_HIGH":
            acknowledge = bool(ins["recovery_ack"] & 1)
            self.ack_seen = self.ack_seen or acknowledge
            stopped = main_run == 0 and cycle.checker_run_enable == 0
            if self.ack_seen and stopped:
                self.phase = 0
                if self.bank_valid and self.num_chains:
                    next_state = "RB_RESTORE"
                    self.restore_words = list(self.banks[self.current_bank])
                else:
                    next_state = "RB_CORE_RESET"
            elif not acknowledge:
                if self.wait_count == self.recovery_timeout:
                    next_state, fatal_entry = "FATAL", True
                    self.fatal_cause = CAUSE_TIMEOUT
                else:
                    self.wait_count += 1

        elif state == "RB_RESTORE":
            if self.phase == self.decide_cycle:
                if crc32_bits(self._stream_bits(self.restore_words)) != self.stored_crc:
                    next_state, fatal_entry = "FATAL", True
                    self.fatal_cause = CAUSE_CRC
                else:
                    next_state = "RB_RELEASE"
                    self.wait_count = 0
            else:
                self.phase += 1

        elif state == "RB_CORE_RESET":
            if self.phase == CORE_RESET_CYCLES - 1:
                next_state = "RB_RELEASE"
                self.wait_count = 0
            else:
                self.phase += 1

        elif state == "RB_RELEASE":
            if not (ins["recovery_ack"] & 1):
                next_state = "RUN"
                self.rollback_count = min(self.rollback_count + 1, COUNT_MAX)
                self.rollbacks = min(self.rollbacks + 1, ROLLBACKS_MAX)
                set_events |= EV_ROLLBACK_DONE
                self._resume()
            elif self.wait_count == self.recovery_timeout:
                next_state, fatal_entry = "FATAL", True
                self.fatal_cause = CAUSE_TIMEOUT
            else:
                self.wait_count += 1

        # a clearing write takes effect before a load in the same cycle
        self.first_mismatch &= ~clear_first

        # rollback entry
        if entry:
            self.fault_pulse = True
            self.mismatch_count = min(self.mismatch_count + 1, COUNT_MAX)
            if self.first_mismatch == 0:
                self.first_mismatch = self.group_reg
            self.pending = False
            self.selftest_busy = False
            selftest_load = None
            if self.rollbacks >= self.rollback_limit:
                next_state, fatal_entry = "FATAL", True
                self.fatal_cause = CAUSE_LIMIT
            else:
                next_state = "RB_WAIT_LOW"
                self.wait_count = 0

        if fatal_entry:
            set_events |= EV_FATAL

        # self-test step and result
        if self.selftest_busy:
            if selftest_load is not None:
                self.selftest_result = selftest_load
                self.selftest_busy = False
                if selftest_load != self.all_groups:
                    set_events |= EV_SELFTEST_FAIL
            else:
                self.selftest_step += 1

        # hold register
        if entry or fatal_entry:
            self.hold = self.safe_out
        elif not cycle.isolate:
            self.hold = ins["main_out"] & self.output_mask

        if state != "RUN" or next_state != "RUN":
            self.timer = 0
        self.events = (self.events & ~clear_events) | set_events
        self.group_reg = cycle.group_next
        self._state = next_state

    def _resume(self):
        self.timer = 0
        self.window = 0

    def _store_bits(self, main_bits, last):
        for chain in range(self.num_chains):
            self.write_bits.append((main_bits >> chain) & 1)
        bank = self.banks[self.write_bank]
        while len(self.write_bits) >= 32 or (last and self.write_bits):
            chunk = self.write_bits[:32]
            self.write_bits = self.write_bits[32:]
            word = 0
            for index, bit in enumerate(chunk):
                word |= bit << index
            bank[self.write_count] = word
            self.write_count += 1
