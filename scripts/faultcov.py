#!/usr/bin/env python3
# =============================================================================
# faultcov.py : kyupy fault coverage and MISR aliasing of the core
# =============================================================================

import argparse
import glob
import os
import random
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "faultcov"
VENV = BUILD / "venv"
VENV_PYTHON = VENV / "bin" / "python"
REQUIREMENTS = ROOT / "dv" / "faultcov" / "requirements.txt"
LIBERTY = ROOT / "dv" / "faultcov" / "mlb_faultcov_cells.lib"
CORE_RTL = ROOT / "dv" / "tb" / "mlb_tb_core.sv"
NETLIST = BUILD / "mlb_tb_core_mapped.v"

# =============================================================================
# Run settings
# =============================================================================

NUM_CHAINS     = 32
CHAIN_LENGTH   = 4
WIDTH          = 16
NUM_FUNC_IN    = 32
NUM_FUNC_OUT   = 32
NUM_PATTERNS   = 1024
SETTLE         = 2
SEED           = 0xC0FFEE04
ALIAS_SAMPLES  = 2000
ALIAS_SEED     = 0x5A11A5
SA_TARGET      = 90.0
TF_TARGET      = 70.0

# Tied low so that the netlist is the capture path alone, without reset or fault injection.
TIED_LOW = ("scan_en", "rst", "fault_enable", "fault_value", "fault_chain",
            "fault_cell", "scan_in")
REMOVED_PORTS = TIED_LOW + ("scan_out", "func_out")


# =============================================================================
# Python environment
# =============================================================================

def find_python():
    candidates = [os.environ.get("FAULTCOV_PYTHON"), shutil.which("python3.12")]
    roots = {os.environ.get("PYENV_ROOT"), os.path.expanduser("~/.pyenv"), "/root/.pyenv"}
    for root in sorted(r for r in roots if r):
        candidates += sorted(glob.glob(f"{root}/versions/3.12*/bin/python3.12"))
    candidates.append(shutil.which("python3.13"))
    for path in candidates:
        if not path:
            continue
        probe = subprocess.run([path, "-c", "import sys; print(sys.version_info[:2] >= (3, 12))"],
                               capture_output=True, text=True)
        if probe.returncode == 0 and probe.stdout.strip() == "True":
            return path
    return None


def ensure_venv():
    if Path(sys.prefix).resolve() == VENV.resolve():
        return
    stamp = VENV / ".installed"
    wanted = REQUIREMENTS.read_text()
    if not (stamp.exists() and stamp.read_text() == wanted and VENV_PYTHON.exists()):
        python = find_python()
        if python is None:
            sys.exit("faultcov: no Python 3.12 or 3.13 found for kyupy (set FAULTCOV_PYTHON)")
        print(f"faultcov: creating {VENV.relative_to(ROOT)} with {python}", flush=True)
        shutil.rmtree(VENV, ignore_errors=True)
        subprocess.run([python, "-m", "venv", str(VENV)], check=True)
        install = subprocess.run([str(VENV_PYTHON), "-m", "pip", "install", "--no-cache-dir",
                                  "--quiet", "-r", str(REQUIREMENTS)])
        if install.returncode != 0:
            sys.exit("faultcov: kyupy could not be installed")
        stamp.write_text(wanted)
    os.execv(str(VENV_PYTHON), [str(VENV_PYTHON), str(Path(__file__).resolve())] + sys.argv[1:])


# =============================================================================
# Netlist
# =============================================================================

def map_core():
    params = " ".join(f"-G {name}={value}" for name, value in (
        ("NUM_CHAINS", NUM_CHAINS), ("CHAIN_LENGTH", CHAIN_LENGTH), ("WIDTH", WIDTH),
        ("NUM_FUNC_IN", NUM_FUNC_IN), ("NUM_FUNC_OUT", NUM_FUNC_OUT)))
    ties = "\n".join(f"connect -set {name} 0" for name in TIED_LOW)
    ports = " ".join(f"w:{name}" for name in REMOVED_PORTS)
    # opt -keepdc keeps the pad cells, whose capture input is their own output.
    script = f"""
read_slang {params} --top mlb_tb_core {CORE_RTL}
hierarchy -check -top mlb_tb_core
proc
flatten
delete -port {ports}
{ties}
setattr -set keep 1 w:cell_q
opt -keepdc
wreduce -keepdc
alumacc
opt -keepdc
techmap
opt -fast -keepdc
dfflibmap -liberty {LIBERTY}
abc -liberty {LIBERTY}
opt_clean -purge
check -assert
tee -o {BUILD / 'mlb_tb_core_stat.txt'} stat -liberty {LIBERTY}
write_verilog -noattr -noexpr {NETLIST}
"""
    env = dict(os.environ, TMPDIR="/tmp")
    log = BUILD / "yosys.log"
    done = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], env=env)
    if done.returncode != 0:
        sys.exit(f"faultcov: Yosys mapping failed (see {log.relative_to(ROOT)})")


def load_circuit():
    from kyupy import verilog

    circuit = verilog.load(str(NETLIST))

    # flop index from the Q net name, read before forks are merged away
    flop_of = {}
    for node in circuit.nodes:
        if node.kind == "DFF":
            net = node.outs[0].reader.name
            if not net.startswith("cell_q["):
                sys.exit(f"faultcov: flop {node.name} drives {net}, not a cell_q bit")
            flop_of[node.name] = int(net[len("cell_q["):-1])
    if sorted(flop_of.values()) != list(range(NUM_CHAINS * CHAIN_LENGTH)):
        sys.exit("faultcov: mapped netlist does not hold every scan cell")

    circuit.eliminate_1to1_forks()
    return circuit, flop_of


# =============================================================================
# Fault simulator
# =============================================================================

class CoreFaultSim:
    """Launch and capture frames of every pattern at once, one fault at a time."""

    def __init__(self, circuit, flop_of, patterns, observed_flops):
        import numpy as np
        from kyupy import logic, logic_sim

        self.np = np
        self.sim = logic_sim.LogicSim2V(circuit, sims=patterns.num_patterns)
        sim = self.sim
        s_nodes = circuit.s_nodes

        # stimulus per s_node position
        values = np.zeros((len(s_nodes), patterns.num_patterns), dtype=np.uint8)
        self.flop_position = {}
        for position, node in enumerate(s_nodes):
            if node.kind == "DFF":
                flop = flop_of[node.name]
                self.flop_position[flop] = position
                values[position] = patterns.cells[flop]
            elif node.name.startswith("func_in["):
                values[position] = patterns.inputs[int(node.name[len("func_in["):-1])]
        sim.s_assign[:] = np.where(values != 0, logic.ONE, logic.ZERO)
        sim.s_to_c()
        self.frame1_inputs = sim.c[sim.pippi_c_locs].copy()

        # good machine, both frames
        sim.c_prop()
        self.frame1_lines = sim.c.copy()
        sim.c_ppo_to_ppi()
        self.frame2_inputs = sim.c[sim.pippi_c_locs].copy()
        sim.c_prop()
        self.frame2_lines = sim.c.copy()

        flops = sorted(self.flop_position)
        ppo_index = {int(s): i for i, s in enumerate(sim.ppio_s_locs)}
        self.flop_ppo_locs = np.array([sim.ppo_c_locs[ppo_index[self.flop_position[f]]] for f in flops])
        observed = [i for i, f in enumerate(flops) if f in observed_flops]
        self.observed_locs = self.flop_ppo_locs[observed]
        self.good_response = self.frame2_lines[self.flop_ppo_locs, 0, :].copy()
        self.good_observed = self.frame2_lines[self.observed_locs, 0, :].copy()

        # fault sites: every line that an operation drives (clock lines have none)
        self.sites = sorted({int(line) for line in sim.ops[:, 1]})

    def line_values(self, line, frame):
        lines = self.frame1_lines if frame == 1 else self.frame2_lines
        return lines[self.sim.c_locs[line], 0, :]

    def _detect(self):
        diff = self.sim.c[self.observed_locs, 0, :] ^ self.good_observed
        return self.np.bitwise_or.reduce(diff, axis=0)

    def stuck_at(self, line, value):
        sim = self.sim
        sim.c[sim.pippi_c_locs] = self.frame1_inputs
        sim.c_prop(fault_line=line, fault_model=value)
        sim.c_ppo_to_ppi()
        sim.c_prop(fault_line=line, fault_model=value)
        return self._detect()

    def transition(self, line, rising):
        # A slow line keeps its launch value in the capture frame. Forcing the
        # launch value on the patterns that launch the transition is exactly that.
        sim = self.sim
        launch = self.line_values(line, 1)
        mask = ~launch if rising else launch
        sim.c[sim.pippi_c_locs] = self.frame2_inputs
        sim.c_prop(fault_line=line, fault_model=0 if rising else 1, fault_mask=mask)
        return self._detect()

    def detect(self, fault):
        kind, line = fault
        if kind in ("sa0", "sa1"):
            return self.stuck_at(line, int(kind[-1]))
        return self.transition(line, kind == "str")

    def response(self, fault):
        """Capture-frame values of every flop under one fault, flop-major, packed."""
        self.detect(fault)
        return self.sim.c[self.flop_ppo_locs, 0, :].copy()


# =============================================================================
# Patterns from the model
# =============================================================================

class PatternSet:
    def __init__(self, layout, result):
        self.num_patterns = len(result.input_bits)
        self.cells = [[0] * self.num_patterns for _ in range(layout.num_cells)]
        self.inputs = [[0] * self.num_patterns for _ in range(NUM_FUNC_IN)]

        # word j of a load ends in cell L-1-j of every chain
        for pattern in range(self.num_patterns):
            for shift, word in enumerate(result.loads[pattern]):
                cell = layout.chain_length - 1 - shift
                for chain in range(layout.num_chains):
                    self.cells[layout.flop(chain, cell)][pattern] = (word >> chain) & 1
            bits = result.input_bits[pattern]
            for index in range(NUM_FUNC_IN):
                self.inputs[index][pattern] = (bits >> index) & 1


def unload_stream(np, layout, responses):
    """Scan-out words in unload order from packed flop-major responses."""
    num_patterns = responses.shape[1] * 8
    bits = np.unpackbits(responses, axis=1, bitorder="little")[:, :num_patterns]
    columns = []
    for shift in range(CHAIN_LENGTH):
        flops = [layout.flop(chain, CHAIN_LENGTH - 1 - shift) for chain in range(NUM_CHAINS)]
        packed = np.ascontiguousarray(np.packbits(bits[flops].T, axis=1, bitorder="little"))
        columns.append(packed.view("<u4")[:, 0])
    return np.stack(columns, axis=1).reshape(-1).tolist()


def signature(model, words, mask):
    misr = 0
    for word in words:
        misr = model.misr_step(misr, model.compact(word, mask, NUM_CHAINS))
    return misr


# =============================================================================
# Structural reach for the miss list
# =============================================================================

def flop_reach(circuit, flop_of):
    """Flops whose D input each line reaches within one clock, as bit masks."""
    reach = [None] * len(circuit.lines)
    order = circuit.topological_line_order()
    for line in reversed(list(order)):
        reader = line.reader
        if reader.kind == "DFF":
            mask = 1 << flop_of[reader.name] if line.reader_pin == 0 else 0
        else:
            mask = 0
            for out in reader.outs:
                if out is not None and reach[out.index] is not None:
                    mask |= reach[out.index]
        reach[line.index] = mask
    q_reach = {}
    for node in circuit.nodes:
        if node.kind == "DFF":
            q_reach[flop_of[node.name]] = reach[node.outs[0].index] if node.outs[0] is not None else 0
    return [m or 0 for m in reach], q_reach


def field_of(flop):
    if flop < WIDTH:
        return "a"
    if flop < 2 * WIDTH:
        return "b"
    if flop < 4 * WIDTH:
        return "p"
    if flop < 6 * WIDTH:
        return "acc"
    if flop < 6 * WIDTH + 2:
        return "x"
    return "pad"


def region_of(mask):
    fields = sorted({field_of(f) for f in range(NUM_CHAINS * CHAIN_LENGTH) if mask >> f & 1})
    return "+".join(fields) if fields else "none"


def pin_label(node, position, output):
    from kyupy.techlib import KYUPY

    if node.kind in ("__fork__", "input"):
        return node.name
    return f"{node.kind} {node.name}.{KYUPY.pin_name(node.kind, position, output)}"


def line_name(line):
    driver, reader = line.driver, line.reader
    if reader.kind == "__fork__":
        return f"{reader.name} (from {pin_label(driver, line.driver_pin, True)})"
    return f"{pin_label(driver, line.driver_pin, True)} > {pin_label(reader, line.reader_pin, False)}"


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="fault coverage and MISR aliasing of the testbench core")
    parser.add_argument("--weight", type=lambda text: int(text, 0), default=0,
                        help="WEIGHT register value for the pattern stream")
    parser.add_argument("--recheck", type=int, default=0, metavar="PATTERNS",
                        help="simulate the missed faults again with a longer stream (up to 65535)")
    args = parser.parse_args()
    if not 0 <= args.recheck <= 65535:
        parser.error("--recheck takes 0 to 65535 patterns")

    BUILD.mkdir(parents=True, exist_ok=True)
    ensure_venv()
    started = time.time()

    import numpy as np
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    import mlb_model as model

    # netlist
    map_core()
    circuit, flop_of = load_circuit()
    print(f"netlist: {circuit.stats['__comb__']} gates, {circuit.stats['__dff__']} flops "
          f"({NETLIST.relative_to(ROOT)})", flush=True)

    # pattern stream
    core = model.CoreConfig(num_chains=NUM_CHAINS, chain_length=CHAIN_LENGTH, width=WIDTH,
                            num_func_in=NUM_FUNC_IN, num_func_out=NUM_FUNC_OUT)
    layout = model.CoreLayout(core)
    mask = 0
    for chain in model.x_chains(core):
        mask |= 1 << chain

    def stream(num_patterns):
        run = model.RunConfig(chain_length=CHAIN_LENGTH, window_count=1, window_patterns=num_patterns,
                              settle=SETTLE, weight=args.weight, seeds=[SEED], masks=[mask],
                              num_chains=NUM_CHAINS, num_func_in=NUM_FUNC_IN)
        return model.simulate_run(run, core)

    result = stream(NUM_PATTERNS)
    model_signature = result.signatures[0]
    if model_signature is None:
        sys.exit("faultcov: model signature is unknown, an X reaches the MISR")
    patterns = PatternSet(layout, result)
    observed = {f for f in range(layout.num_cells) if not mask >> layout.position(f)[0] & 1}
    print(f"patterns: {patterns.num_patterns} from seed 0x{SEED:08X}, weight 0x{args.weight:04X}, "
          f"{NUM_CHAINS} chains x {CHAIN_LENGTH}, mask 0x{mask:08X}", flush=True)

    # good machine against the model signature
    fsim = CoreFaultSim(circuit, flop_of, patterns, observed)
    good_words = unload_stream(np, layout, fsim.good_response)
    good_signature = signature(model, good_words, mask)
    if good_signature != model_signature:
        sys.exit(f"faultcov: netlist signature 0x{good_signature:08X} differs from the model's "
                 f"0x{model_signature:08X}")
    print(f"good machine: signature 0x{good_signature:08X} matches the model", flush=True)

    # fault simulation
    reach, q_reach = flop_reach(circuit, flop_of)
    detected = []
    missed = []
    counts = {}
    for family, kinds in (("stuck-at", ("sa0", "sa1")), ("transition", ("str", "stf"))):
        family_started = time.time()
        total = found = 0
        for line in fsim.sites:
            for kind in kinds:
                hits = fsim.detect((kind, line))
                total += 1
                if hits.any():
                    found += 1
                    detected.append((kind, line))
                else:
                    missed.append((kind, line))
        counts[family] = (found, total)
        print(f"{family}: {found} of {total} detected ({100.0 * found / total:.2f} %), "
              f"{time.time() - family_started:.0f} s", flush=True)

    # miss list
    print("\nmissed faults (model, reason, cells reached, site):")
    observed_mask = sum(1 << f for f in observed)
    reasons = {}
    for kind, line in missed:
        launch = fsim.line_values(line, 1)
        capture = fsim.line_values(line, 2)
        reached = reach[line]
        if kind in ("sa0", "sa1"):
            family = "stuck-at"
            stuck = 0 if kind == "sa0" else 0xFF
            excited = ((launch ^ stuck) | (capture ^ stuck)).any()
            idle = "never excited"
            for flop in range(layout.num_cells):
                if reach[line] >> flop & 1:
                    reached |= q_reach.get(flop, 0)
        else:
            family = "transition"
            excited = ((~launch & capture) if kind == "str" else (launch & ~capture)).any()
            idle = "never launched"
        if not reached & observed_mask:
            reason = "no observed cell"
        elif not excited:
            reason = idle
        else:
            reason = "not propagated"
        region = region_of(reach[line])
        reasons[(family, reason, region)] = reasons.get((family, reason, region), 0) + 1
        print(f"  {kind:4s} {reason:17s} {region:6s} {line_name(circuit.lines[line])}")

    print("\nmissed faults by reason:")
    for (family, reason, region), count in sorted(reasons.items()):
        print(f"  {family:11s} {reason:17s} {region:6s} {count:5d}")

    # longer stream on the misses, to tell random-resistant faults from redundant ones
    if args.recheck:
        recheck = CoreFaultSim(circuit, flop_of, PatternSet(layout, stream(args.recheck)), observed)
        still = 0
        for fault in missed:
            hits = recheck.detect(fault)
            if hits.any():
                first = int(np.flatnonzero(np.unpackbits(hits, bitorder="little"))[0])
                print(f"recheck: {fault[0]} {line_name(circuit.lines[fault[1]])} detected at pattern {first}")
            else:
                still += 1
        print(f"recheck: {still} of {len(missed)} misses also escape {args.recheck} patterns", flush=True)

    # aliasing
    alias_started = time.time()
    rng = random.Random(ALIAS_SEED)
    sample = rng.sample(detected, min(ALIAS_SAMPLES, len(detected)))
    aliased = []
    for fault in sample:
        words = unload_stream(np, layout, fsim.response(fault))
        if signature(model, words, mask) == good_signature:
            aliased.append(fault)
    for kind, line in aliased:
        print(f"aliased: {kind} {line_name(circuit.lines[line])}")
    print(f"aliasing: {len(aliased)} of {len(sample)} sampled detected faults aliased "
          f"({time.time() - alias_started:.0f} s)", flush=True)

    # figures
    sa_found, sa_total = counts["stuck-at"]
    tf_found, tf_total = counts["transition"]
    sa_cover = 100.0 * sa_found / sa_total
    tf_cover = 100.0 * tf_found / tf_total
    print("\n" + "=" * 60)
    print(f"{'figure':24s}{'result':>16s}{'target':>12s}")
    print(f"{'stuck-at coverage':24s}{sa_cover:15.2f}%{SA_TARGET:11.1f}%")
    print(f"{'transition coverage':24s}{tf_cover:15.2f}%{TF_TARGET:11.1f}%")
    print(f"{'stuck-at faults':24s}{f'{sa_found}/{sa_total}':>16s}")
    print(f"{'transition faults':24s}{f'{tf_found}/{tf_total}':>16s}")
    print(f"{'aliased of sampled':24s}{f'{len(aliased)}/{len(sample)}':>16s}{0:12d}")
    print(f"{'run time':24s}{time.time() - started:15.0f}s")
    print("=" * 60)

    failures = []
    if sa_cover < SA_TARGET:
        failures.append("stuck-at coverage below target")
    if tf_cover < TF_TARGET:
        failures.append("transition coverage below target")
    if aliased:
        failures.append("MISR aliasing")
    if len(sample) < ALIAS_SAMPLES:
        failures.append("fewer detected faults than aliasing samples")
    for text in failures:
        print(f"FAIL: {text}")
    if not failures:
        print("faultcov: all targets met")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
