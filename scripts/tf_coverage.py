#!/usr/bin/env python3
"""Transition-fault coverage of the demonstrator under the block's own pseudo-random patterns."""

import argparse
import os
import re
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv/demo"))

import demo_oracle  # noqa: E402
from encode_cubes import TABLES, WIDTH, bits, parse_tables, ring_step  # noqa: E402

CHAINS = demo_oracle.CHAINS
CHAIN_LEN = demo_oracle.CHAIN_LEN
CELLS = demo_oracle.CELLS
OBSERVED_CELLS = min(demo_oracle.X_CHAINS) * CHAIN_LEN
PATTERNS = 16384
TARGET_ES = 80.0
TARGET_GAIN = 10.0
ORACLE_PATTERNS = 3
SLOW_TO_RISE, SLOW_TO_FALL = 0, 1
STUCK_AT = {SLOW_TO_RISE: 0, SLOW_TO_FALL: 1}


# Patterns

def scan_in(tables, seed, loads, length):
    """Slice of every strobe of the first loads of a pure-BIST run, as [load, shift, chain]."""
    jump = np.eye(WIDTH, dtype=np.uint8)
    for _ in range(length):
        jump = ring_step(tables, jump)
    jump = jump.astype(np.int64)

    # Generator at the first shift of every load
    starts = np.empty((WIDTH, loads), dtype=np.uint8)
    state = bits(seed, WIDTH).astype(np.int64)
    for load in range(loads):
        starts[:, load] = state
        state = (jump @ state) & 1

    taps = tables["taps"][:CHAINS]
    slices = np.empty((length, CHAINS, loads), dtype=np.uint8)
    state = starts
    for shift in range(length):
        slices[shift] = np.bitwise_xor.reduce(state[taps], axis=1)
        state = ring_step(tables, state)
    return slices.transpose(2, 0, 1)


def chain_contents(slices):
    """Cell values after each load, as [state bit, load] with state bit 250 c + i."""
    cells = slices[:, ::-1][:, :CHAIN_LEN]
    return np.ascontiguousarray(cells.transpose(2, 1, 0).reshape(CELLS, -1))


def check_run(tables, folder):
    """Compare the generator with the scan-in bits of the model's oracle request of one test run."""
    runs = re.findall(r"run: (.*)", (folder / "run.log").read_text())
    if not runs:
        raise RuntimeError(f"no run line in {folder / 'run.log'}")
    fields = dict(re.findall(r"(\bmode|\bL|\bN|top-up|seed) (\S+)", runs[-1]))
    mode, length, patterns = int(fields["mode"]), int(fields["L"]), int(fields["N"])
    if mode not in (0, 2) or fields.get("top-up") != "0":
        raise RuntimeError(f"last run of {folder} is not pure-BIST LOC or ES: {runs[-1]}")

    # Every shift pulses all four domains, so the strobes are the lines with all shift bits set
    shifts = [line.split()[4] for line in (folder / "model_oracle_req.txt").read_text().splitlines()
              if line.startswith("c ") and line.split()[3] == "f"]
    loads = (2 if mode == 2 else 1) * patterns + 1
    model = np.array([[int(bit) for bit in text] for text in shifts], dtype=np.uint8)
    ours = scan_in(tables, int(fields["seed"], 16), loads, length).reshape(-1, CHAINS)
    if model.shape != ours.shape:
        raise RuntimeError(f"request has {len(model)} strobes, the run has {len(ours)}")
    wrong = int(np.count_nonzero(model != ours))
    print(f"pattern check: {folder.name}, {'ES' if mode == 2 else 'LOC'}, L {length}, N {patterns}, "
          f"seed {fields['seed']}: {len(ours)} strobes x {CHAINS} chains, {wrong} bits differ")
    return wrong == 0


# Netlist

class FaultSimulator:
    """Two-frame simulation of pl_demo_logic on kyupy's two-valued simulator, one pattern per bit."""

    def __init__(self, path, patterns):
        if not os.path.isfile(path):
            raise RuntimeError(f"netlist {path} not found (run make demo-netlist)")
        folder = os.path.dirname(os.path.abspath(path))
        os.environ.setdefault("NUMBA_CACHE_DIR", os.path.join(folder, "numba_cache"))
        import numba
        import kyupy.logic_sim as logic_sim
        from kyupy import logic

        # The kernel is compiled once into the cache beside the netlist, as for the oracle
        if hasattr(logic_sim.c_prop_2v_cpu, "py_func"):
            logic_sim.c_prop_2v_cpu = numba.njit(cache=True)(logic_sim.c_prop_2v_cpu.py_func)
        self.kernel = logic_sim.c_prop_2v_cpu
        self.logic = logic

        circuit = demo_oracle.Netlist._load(path)
        self.sim = logic_sim.LogicSim2V(circuit, sims=patterns)
        self.ops = self.sim.ops
        self.locs = self.sim.c_locs
        self.lines = len(circuit.lines)
        # Circuit.s_nodes is rebuilt on every access, so it is read once
        nodes = circuit.s_nodes
        position = {node.name: index for index, node in enumerate(nodes)}
        names = [node.name for node in nodes]

        def ports(name, width):
            entries = [f"{name}[{bit}]" for bit in range(width)] if width > 1 else [name]
            return np.array([position[entry] for entry in entries])

        self.state_in = ports("i_state", CELLS)
        self.state_out = ports("o_state_nxt", CELLS)
        self.reset = ports("i_rst_n", 1)
        self.sources = np.concatenate([ports("i_sram_rd_data", 32), ports("i_async_in", 1)])

        # Drivers, and the lines of the ports
        self.driver = np.full(self.lines, -1)
        self.driver[self.ops[:, 1]] = np.arange(len(self.ops))
        buffers = self.ops[self.ops[:, 2] >= self.sim.ppi_offset]
        ports_in = buffers[:, 2] - self.sim.ppi_offset
        self.port_line = {names[port]: int(line) for port, line in zip(ports_in, buffers[:, 1])}
        self.names = names
        self.output_line = np.array([nodes[p].ins[0].index for p in self.state_out])

        # Readers of every line, for the fan-out cones
        inputs = self.ops[:, 2:6]
        rows, columns = np.nonzero(inputs < self.lines)
        read = inputs[rows, columns]
        order = np.argsort(read, kind="stable")
        reader_rows = rows[order]
        start = np.searchsorted(read[order], np.arange(self.lines + 1))
        self.readers = [reader_rows[start[i]:start[i + 1]].tolist() for i in range(self.lines)]
        self.cones = {}
        self.observed_lines = self.output_line[:OBSERVED_CELLS]
        self.observed_locs = {}

    def input_lines(self, ports):
        return [self.port_line[self.names[port]] for port in ports]

    def cone(self, line):
        """Rows of the driver of a line and of every op downstream of it, in evaluation order."""
        if line not in self.cones:
            first = int(self.driver[line])
            seen = {first}
            stack = [first]
            while stack:
                row = stack.pop()
                for reader in self.readers[self.ops[row, 1]]:
                    if reader not in seen:
                        seen.add(reader)
                        stack.append(reader)
            self.cones[line] = np.array(sorted(seen), dtype=np.int32)
        return self.cones[line]

    def reach(self, lines):
        """Every line in the fan-out of the given lines, including them."""
        found = set(int(line) for line in lines)
        stack = list(found)
        while stack:
            for reader in self.readers[stack.pop()]:
                line = int(self.ops[reader, 1])
                if line not in found:
                    found.add(line)
                    stack.append(line)
        return found

    def observed(self, line):
        """Locations of the observed flop inputs in the cone of a line."""
        if line not in self.observed_locs:
            outputs = self.ops[self.cone(line), 1]
            self.observed_locs[line] = self.locs[outputs[np.isin(outputs, self.observed_lines)]]
        return self.observed_locs[line]

    def evaluate(self, state):
        # The X sources stay at 0. Their cone reaches no observed flop (see classify), so no
        # observed value depends on them.
        self.sim.s_assign[:, :] = self.logic.ZERO
        self.sim.s_assign[self.state_in, :] = state * self.logic.ONE
        self.sim.s_assign[self.reset, :] = self.logic.ONE
        self.sim.s_to_c()
        self.sim.c_prop()
        self.sim.c_to_s()
        return (self.sim.s_result[self.state_out] == self.logic.ONE).astype(np.uint8)

    def detect(self, line, polarity, initial, final, good):
        """True if the fault shows at an observed flop in a pattern where it is launched."""
        if polarity == SLOW_TO_RISE:
            launched = ~initial & final
        else:
            launched = initial & ~final
        if not launched.any():
            return False
        rows = self.cone(line)
        ops = self.ops[rows]
        outputs = self.locs[ops[:, 1]]
        self.kernel(ops, self.locs, self.sim.c, line, launched, STUCK_AT[polarity])
        seen = self.observed(line)
        found = bool(np.any(self.sim.c[seen] != good[seen]))
        self.sim.c[outputs] = good[outputs]
        return found


# Measurement

def classify(simulator):
    """Tied lines, and the check that no X can reach an observed flop."""
    observed = set(simulator.output_line[:OBSERVED_CELLS].tolist())
    free = simulator.reach(simulator.input_lines(np.concatenate([simulator.state_in, simulator.sources])))
    tied = np.array(sorted(set(range(simulator.lines)) - free), dtype=np.int64)

    x_lines = simulator.reach(simulator.input_lines(simulator.sources))
    x_cells = np.flatnonzero(np.isin(simulator.output_line, list(x_lines)))
    x_v2 = simulator.reach(simulator.input_lines(simulator.state_in[x_cells]))
    problems = []
    if x_lines & observed:
        problems.append(f"the X sources reach {len(x_lines & observed)} observed flops")
    if x_v2 & observed:
        problems.append(f"the {len(x_cells)} cells that capture X reach "
                        f"{len(x_v2 & observed)} observed flops")
    print(f"X sources reach {len(x_cells)} cells, all on chains 14 and 15: "
          f"{'yes' if np.all(x_cells >= OBSERVED_CELLS) else 'NO'}")
    return tied, problems


def run_mode(simulator, mode, contents, faults, lines):
    started = time.time()
    first = contents[:, 0::2] if mode == "es" else contents
    response = simulator.evaluate(first)
    initial = simulator.sim.c[simulator.locs[lines], 0].copy()
    captured = simulator.evaluate(contents[:, 1::2] if mode == "es" else response)
    final = simulator.sim.c[simulator.locs[lines], 0].copy()
    good = simulator.sim.c.copy()

    index = np.full(simulator.lines, -1)
    index[lines] = np.arange(len(lines))
    detected = np.zeros(len(faults), dtype=bool)
    for number, (line, polarity) in enumerate(faults):
        position = index[line]
        detected[number] = simulator.detect(int(line), int(polarity), initial[position],
                                            final[position], good)
    return detected, captured[:, :ORACLE_PATTERNS], time.time() - started


def check_oracle(tables, args, netlist, mode, captured):
    """Run the first patterns through the oracle and compare its unloads with the two frames."""
    count = captured.shape[1]
    loads = 2 * count + 1 if mode == "es" else count + 1
    slices = scan_in(tables, args.seed, loads, args.length)
    partition = demo_oracle.Partition(netlist, True)
    idle = np.zeros(CHAINS, dtype=np.uint8)
    hold = 0 if mode == "es" else 0xF

    def load(number):
        return np.array([partition.step(0, hold, 0, 0xF, slices[number, shift])
                         for shift in range(args.length)])

    unloads = []
    for pattern in range(count + 1):
        if mode == "es":
            unloads.append(load(2 * pattern))
            if pattern == count:
                break
            partition.step(0, 0xF, 0, 0, idle)
            load(2 * pattern + 1)
            partition.step(0, 0xF, 0, 0, idle)
        else:
            unloads.append(load(pattern))
            if pattern == count:
                break
            partition.step(0, 0xF, 0xF, 0, idle)
        partition.step(0, 0xF, 0xF, 0, idle)

    # Shift k of an unload shows cell 249 - k
    unloaded = np.stack([unload[CHAIN_LEN - 1::-1].T.reshape(CELLS) for unload in unloads[1:]], axis=1)
    unloaded = unloaded[:OBSERVED_CELLS]
    expected = captured[:OBSERVED_CELLS]
    unknown = int(np.count_nonzero(unloaded == demo_oracle.X))
    wrong = int(np.count_nonzero((unloaded != expected) & (unloaded != demo_oracle.X)))
    print(f"oracle check {mode.upper()}: {count} patterns, {unloaded.size} observed bits, "
          f"{wrong} differ, {unknown} unknown")
    return wrong == 0 and unknown == 0


def interval(coverage, count):
    return 196.0 * np.sqrt(coverage / 100.0 * (1 - coverage / 100.0) / count)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    option = parser.add_argument
    option("--netlist", help="gate-level netlist of pl_demo_logic (without it, only the pattern check runs)")
    option("--patterns", type=int, default=PATTERNS, help=f"patterns per mode (default {PATTERNS})")
    option("--length", type=int, default=CHAIN_LEN, help=f"chain length L (default {CHAIN_LEN})")
    option("--seed", type=lambda text: int(text, 16), default=1, help="CFG_SEED in hex (default 1)")
    option("--sample", type=int, default=0, help="random sample of this many faults (default all)")
    option("--sample-seed", type=int, default=1, help="seed of the fault sample (default 1)")
    option("--check-run", action="append", default=[], metavar="DIR",
           help="top-level test run folder whose oracle request the generator must match")
    args = parser.parse_args()

    started = time.time()
    tables = parse_tables(TABLES)
    ok = True
    try:
        # Generator against the model
        for folder in args.check_run:
            ok &= check_run(tables, Path(folder))
        if not args.netlist:
            if not args.check_run:
                raise RuntimeError("give --netlist, --check-run or both")
            print(f"pattern check: {'PASS' if ok else 'FAIL'}")
            return 0 if ok else 1

        if args.length < CHAIN_LEN or args.length > 256 or args.patterns % 8:
            raise RuntimeError(f"need {CHAIN_LEN} <= L <= 256 and a pattern count that is a multiple of 8")
        simulator = FaultSimulator(args.netlist, args.patterns)
        tied_lines, problems = classify(simulator)
        if problems:
            raise RuntimeError("X can reach an observed flop, so two-valued results would not hold: "
                               + "; ".join(problems))

        # Fault list: both transitions on every line driven by a gate, branch or port
        faults = np.array([(line, polarity) for line in range(simulator.lines)
                           for polarity in (SLOW_TO_RISE, SLOW_TO_FALL)])
        if args.sample:
            rng = np.random.default_rng(args.sample_seed)
            faults = faults[np.sort(rng.choice(len(faults), size=args.sample, replace=False))]
        tied = np.isin(faults[:, 0], tied_lines)
        lines = np.unique(faults[:, 0])
        print(f"{simulator.lines} lines, {2 * simulator.lines} faults, {2 * len(tied_lines)} on tied lines "
              f"(the functional reset and constants); simulated {len(faults)}"
              + (f" (random sample, seed {args.sample_seed})" if args.sample else " (all)"))
        print(f"patterns {args.patterns} per mode, L {args.length}, seed {args.seed:x}, "
              f"observed flops {OBSERVED_CELLS} (chains 0 to 13)")

        # LOC pattern n is load n of its run, the same bits as the first loads of the ES run
        contents = {"es": chain_contents(scan_in(tables, args.seed, 2 * args.patterns, args.length))}
        contents["loc"] = contents["es"][:, :args.patterns]

        detected = {}
        seconds = {}
        oracle = demo_oracle.Netlist(args.netlist)
        for mode in ("es", "loc"):
            detected[mode], captured, seconds[mode] = run_mode(simulator, mode, contents[mode], faults, lines)
            ok &= check_oracle(tables, args, oracle, mode, captured)
            if detected[mode][tied].any():
                raise RuntimeError(f"{mode}: a fault on a tied line was detected")
    except (RuntimeError, KeyError, OSError, ValueError,
            demo_oracle.OracleError, demo_oracle.XRuleError) as error:
        print(f"tf_coverage: error: {error}")
        print("pattern check: FAIL" if not args.netlist
              else "transition-fault coverage: FAIL (measurement did not run)")
        return 1

    # Results over all faults, and over the faults not on tied lines
    total = len(faults)
    testable = total - int(tied.sum())
    coverage = {}
    print("mode  detected  all faults  coverage  without tied  coverage  time")
    for mode in ("es", "loc"):
        hits = int(detected[mode].sum())
        coverage[mode] = (100.0 * hits / total, 100.0 * hits / testable)
        print(f"{mode.upper():4}  {hits:8}  {total:10}  {coverage[mode][0]:7.2f}%  {testable:12}  "
              f"{coverage[mode][1]:7.2f}%  {seconds[mode]:3.0f} s")
    es, loc = coverage["es"][0], coverage["loc"][0]
    gain = es - loc
    print(f"difference ES - LOC: {gain:.2f} points over all faults, "
          f"{coverage['es'][1] - coverage['loc'][1]:.2f} points without tied")
    if args.sample:
        print(f"95% interval over all faults: +-{interval(es, total):.2f} points (ES), "
              f"+-{interval(loc, total):.2f} points (LOC)")
    print(f"time {time.time() - started:.0f} s")

    passed = ok and es >= TARGET_ES and gain >= TARGET_GAIN
    print(f"transition-fault coverage: {'PASS' if passed else 'FAIL'} over all faults, ES {es:.2f}% "
          f"(target {TARGET_ES:.0f}%), ES - LOC {gain:.2f} points (target {TARGET_GAIN:.0f})"
          + ("" if ok else ", pattern check FAILED"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
