#!/usr/bin/env python3
"""Encode top-up test cubes into channel streams, and measure how many encode."""
import argparse
import re
import sys
import time
from pathlib import Path

import galois
import numpy as np

GF2 = galois.GF(2)
ROOT = Path(__file__).resolve().parent.parent
TABLES = ROOT / "rtl/pkg/pl_lbist_tables_pkg.sv"

WIDTH = 64
CHAINS = 256
CHANNELS = 8
MASK_BEATS = 32
SEED_BEATS = WIDTH // CHANNELS
DATA, MASK, SEED = 0, 1, 2
MODES = {"loc": 0, "los": 1, "es": 2}
TARGET = 98.0
RING_POLY = (64, 58, 57, 56, 51, 50, 49, 43, 0)
BEAT_BITS = ((np.arange(256)[:, None] >> np.arange(CHANNELS)) & 1).astype(np.uint8)

FORMAT = """\
Stream files (written with --write DIR, as DIR/NAME.beats and DIR/NAME.cube):

  Both files start with one comment line, "// " and the command that wrote
  them, which a testbench skips with $fgets.

  NAME.beats holds one header line and then every beat that the block
  samples on i_chan_in in a top-up run, in sampling order:
    <L> <patterns> <launch mode> <per-pattern masks> <seed>   %d %d %d %d %h
    <kind> <beat>                                             %d %h
  The launch mode is the CFG_MODE code (0 LOC, 1 LOS, 2 ES) and the seed is
  the 64-bit CFG_SEED value in hex. The kind is the o_chan_in_kind code of
  the beat (0 data, 1 mask, 2 seed) and the beat is two hex digits, bit i
  being channel i. The run starts with the 8 seed beats of the prologue
  (seed beat b carries bits 8b to 8b+7 of the channel seed). Then every load
  follows shift by shift: the beat of the shift cycle's first clock if it has
  one, then the data beat of the shift in the second clock. The first-clock
  beat is a mask beat in shift cycles 0 to 31 of a pattern's load (the V2
  load in ES) with per-pattern masks, or a seed beat of the next load in
  shift cycles K0 to K0+7 (K0 = 32 with per-pattern masks, 0 without) of
  every load but the final unload.
  Mask beats are 00, so no chain is masked. A testbench reads the next line
  at every o_chan_in_strobe and can compare the kind with o_chan_in_kind.

  NAME.cube holds the care bits, one per line, as
    <load> <chain> <cell> <value>                             %d %d %d %d
  Loads are counted from 0 over the whole run (V1 and V2 separately in ES,
  the final unload last). Cell i of a load is filled by shift L-1-i, so its
  value shows on o_chain_si[chain] at that strobe. The same format is read
  by --cubes, where lines starting with // are skipped.
"""


# Tables

def parse_tables(path):
    text = path.read_text()
    sizes = {"RING_FB_SRC": 5, "RING_FB_DST": 5, "INJECT_POS": CHANNELS, "PS_TAPS": 3 * CHAINS}
    tables = {}
    for name, size in sizes.items():
        match = re.search(rf"\b{name}\s*=\s*'\{{(.*?)\}};", text, re.S)
        if not match:
            sys.exit(f"error: {name} not found in {path}")
        body = re.sub(r"//[^\n]*", "", match.group(1))
        values = [int(v) for v in re.findall(r"\d+'d(\d+)", body)]
        if len(values) != size or max(values) >= WIDTH:
            sys.exit(f"error: {name} in {path} has {len(values)} entries, expected {size}")
        tables[name] = values
        if name == "PS_TAPS":
            labels = [int(c) for c in re.findall(r"//\s*chain\s+(\d+)", match.group(1))]

    # Packed arrays are listed from the top index down
    if labels != list(range(CHAINS - 1, -1, -1)):
        sys.exit(f"error: PS_TAPS rows in {path} are not labelled chain 255 down to 0")
    return {
        "source": np.array(tables["RING_FB_SRC"][::-1]),
        "destination": np.array(tables["RING_FB_DST"][::-1]),
        "inject": np.array(tables["INJECT_POS"][::-1]),
        "taps": np.array(tables["PS_TAPS"]).reshape(CHAINS, 3)[::-1].copy(),
    }


# Generator model

def ring_step(tables, state):
    """One step without injection, on a bit vector or on rows of variables."""
    following = np.roll(state, 1, axis=0)
    following[tables["destination"]] ^= state[tables["source"]]
    return following


def bits(value, count):
    return ((value >> np.arange(count, dtype=object)) & 1).astype(np.uint8)


def word(vector):
    return sum(int(b) << i for i, b in enumerate(vector))


def load_states(tables, length):
    """G' of every shift of a load over the load's own variables.

    Variables 0 to 63 are G' at the first shift (the generator after the channel
    seed). Variable 64 + 8m + i is channel i of the load's data beat m. Beat m
    reaches the generator at shift m + 3, so only beats 0 to L-4 count. The two
    beats of the previous load that land in this one are zero by construction.
    """
    beats = length - 3
    state = np.zeros((WIDTH, WIDTH + CHANNELS * beats), dtype=np.uint8)
    state[:, :WIDTH] = np.eye(WIDTH, dtype=np.uint8)
    states = np.empty((length,) + state.shape, dtype=np.uint8)
    for shift in range(length):
        states[shift] = state
        state = ring_step(tables, state)
        beat = shift - 2
        if 0 <= beat < beats:
            state[tables["inject"], WIDTH + CHANNELS * beat + np.arange(CHANNELS)] ^= 1
    return states


def cube_rows(tables, states, cube):
    length = len(states)
    chains, cells, _ = cube.T
    taps = tables["taps"][chains]
    shifts = length - 1 - cells
    return np.bitwise_xor.reduce(states[shifts[:, None], taps], axis=1)


# Solver

def solve(rows, values):
    """Row-reduce [A | b] and return a solution (None if there is none) and the rank of A."""
    width = rows.shape[1]
    reduced = np.asarray(GF2(np.column_stack([rows, values])).row_reduce())
    pivots = reduced[:, :width].any(axis=1)
    rank = int(pivots.sum())
    if np.any(reduced[~pivots, width]):
        return None, rank
    solution = np.zeros(width, dtype=np.uint8)
    for row in np.flatnonzero(pivots):
        solution[np.argmax(reduced[row, :width])] = reduced[row, width]
    return solution, rank


# Runs and streams

def load_count(mode, patterns):
    return (2 if mode == "es" else 1) * patterns + 1


def encode_run(tables, states, cubes, loads, prpg_seed, rng):
    """Channel seed and data beats of every load, or the misses.

    A load with care bits takes the solver's values with free variables at 0.
    Any other load gets a random G' and zero beats. Either way its last three
    beats are zero, which keeps the next load's equations free of constants.
    """
    length = len(states)
    state = bits(prpg_seed, WIDTH)
    seeds, data, misses = [], [], []
    for load in range(loads):
        beats = np.zeros((length, CHANNELS), dtype=np.uint8)
        cube = cubes.get(load)
        if cube is None:
            start = rng.integers(0, 2, WIDTH, dtype=np.uint8)
        else:
            rows = cube_rows(tables, states, cube)
            solution, rank = solve(rows, cube[:, 2])
            if solution is None:
                misses.append((load, len(cube), len(cube) - rank))
                solution = np.zeros(rows.shape[1], dtype=np.uint8)
            start = solution[:WIDTH]
            beats[: length - 3] = solution[WIDTH:].reshape(-1, CHANNELS)
        seeds.append(word(start ^ state))
        data.append([word(b) for b in beats])

        # Generator state at the next load, before its seed
        state = start
        delayed = [np.zeros(CHANNELS, dtype=np.uint8)] * 2
        for shift in range(length):
            state = ring_step(tables, state)
            state[tables["inject"]] ^= delayed[-2]
            delayed.append(beats[shift])
    return seeds, data, misses


def channel_beats(seeds, data, mode, masks):
    """Every sampled beat of the run as (kind, value), in sampling order."""
    def seed_beat(seed, index):
        return (SEED, (seed >> (CHANNELS * index)) & 0xFF)

    first_seed = MASK_BEATS if masks else 0
    stream = [seed_beat(seeds[0], b) for b in range(SEED_BEATS)]
    for load, beats in enumerate(data):
        final = load == len(data) - 1
        mask_load = masks and not final and (mode != "es" or load % 2 == 1)
        for shift, value in enumerate(beats):
            if mask_load and shift < MASK_BEATS:
                stream.append((MASK, 0))
            elif not final and first_seed <= shift < first_seed + SEED_BEATS:
                stream.append(seed_beat(seeds[load + 1], shift - first_seed))
            stream.append((DATA, value))
    return stream


def simulate(tables, stream, length, prpg_seed):
    """Decompress a beat stream into the chain contents of every load."""
    state = bits(prpg_seed, WIDTH)
    seeds, pending, slices = [], [], []
    delayed = [0, 0]
    for kind, value in stream:
        if kind == SEED:
            pending.append(value)
            if len(pending) == SEED_BEATS:
                seeds.append(sum(v << (CHANNELS * b) for b, v in enumerate(pending)))
                pending = []
        if kind != DATA:
            continue

        # Channel seed at the first shift of every load
        load, shift = divmod(len(slices), length)
        if shift == 0:
            if load >= len(seeds):
                raise ValueError(f"load {load} starts before its channel seed is complete")
            state = state ^ bits(seeds[load], WIDTH)

        slices.append(state)
        state = ring_step(tables, state)
        state[tables["inject"]] ^= BEAT_BITS[delayed[-2]]
        delayed.append(value)

    if len(slices) % length or pending or len(seeds) != len(slices) // length:
        raise ValueError("stream ends inside a load or a seed, or carries a seed too many")
    slices = np.bitwise_xor.reduce(np.array(slices)[:, tables["taps"]], axis=2)
    return slices.reshape(-1, length, CHAINS)[:, ::-1].transpose(0, 2, 1)


def random_cube(rng, care, length):
    places = rng.choice(CHAINS * length, size=care, replace=False)
    return np.column_stack([places // length, places % length, rng.integers(0, 2, care)])


def failed_bits(contents, load, cube):
    return int(np.count_nonzero(contents[load, cube[:, 0], cube[:, 1]] != cube[:, 2]))


# Measurement

def measure(tables, args):
    length = 256
    states = load_states(tables, length)
    rng = np.random.default_rng(args.seed)
    started = time.time()
    print(f"L = {length}, {CHAINS} chains, {states.shape[2]} variables per load, seed {args.seed}")
    print("care bits  cubes  encoded without masks  encoded with masks  percent")
    encoded = np.zeros(2, dtype=int)
    misses, broken = [], []
    same_scan_in = True
    index = 0
    for care in args.care:
        group = np.zeros(2, dtype=int)
        for _ in range(args.cubes_per_size):
            cube = random_cube(rng, care, length)

            # The cube is load 1 of a two-pattern LOC run, so its seed rides in load 0
            seeds, data, missed = encode_run(tables, states, {1: cube}, 3, 1, rng)
            if missed:
                misses.append((index, care, missed[0][2]))
            else:
                contents = [simulate(tables, channel_beats(seeds, data, "loc", masks), length, 1)
                            for masks in (False, True)]
                wrong = np.array([failed_bits(c, 1, cube) for c in contents])
                group += wrong == 0
                same_scan_in &= np.array_equal(*contents)
                if wrong.any():
                    broken.append((index, care, wrong))
            index += 1
        encoded += group
        print(f"{care:9}  {args.cubes_per_size:5}  {group[0]:21}  {group[1]:18}  "
              f"{100 * group.min() / args.cubes_per_size:7.2f}")

    print("scan-in values with and without per-pattern masks: "
          + ("identical, so the equations do not differ" if same_scan_in else "DIFFERENT"))
    for number, care, deficiency in misses:
        print(f"miss: cube {number}, {care} care bits, rank deficiency {deficiency}")
    for number, care, wrong in broken:
        print(f"forward check FAILED: cube {number}, {care} care bits, "
              f"{wrong[0]} wrong care bits without masks and {wrong[1]} with masks")
    percent = 100 * encoded.min() / index
    verdict = "pass" if percent >= TARGET and not broken and same_scan_in else "FAIL"
    print(f"time {time.time() - started:.0f} s")
    print(f"encoding: {verdict} {percent:.2f}% of {index} cubes with up to "
          f"{max(args.care)} care bits (target {TARGET:.0f}%)")
    return verdict == "pass"


# Self-test

def self_test(tables):
    ok = True

    # Successors of one-hot states, worked out by hand from the connection table
    expected = {13: (14, 7), 22: (23, 15), 38: (39, 33), 48: (49, 41), 55: (56, 48),
                63: (0,), 4: (5,)}
    for flop, successor in expected.items():
        got = ring_step(tables, bits(1 << flop, WIDTH))
        if word(got) != sum(1 << f for f in successor):
            print(f"self-test FAILED: successor of flop {flop} is {np.flatnonzero(got)}")
            ok = False

    # Characteristic polynomial from the specification, and full period
    step = GF2(ring_step(tables, np.eye(WIDTH, dtype=np.uint8)))
    identity = GF2.Identity(WIDTH)
    polynomial = GF2.Zeros((WIDTH, WIDTH))
    for degree in range(WIDTH, -1, -1):
        polynomial = polynomial @ step
        if degree in RING_POLY:
            polynomial += identity
    period = 2**WIDTH - 1
    factors = (3, 5, 17, 257, 641, 65537, 6700417)
    if np.any(polynomial) or np.any(np.linalg.matrix_power(step, period) != identity) or any(
            np.array_equal(np.linalg.matrix_power(step, period // q), identity) for q in factors):
        print("self-test FAILED: ring does not match the specified primitive polynomial")
        ok = False

    # Phase-shifter taps of the first and last chain, read off the table
    if set(tables["taps"][0]) != {11, 12, 37} or set(tables["taps"][255]) != {12, 39, 46}:
        print("self-test FAILED: phase-shifter taps are not in chain order")
        ok = False

    # Channel i of the beat of strobe 0 lands on flop 8i + 4 of G_3
    states = load_states(tables, 16)
    channel = WIDTH + np.arange(CHANNELS)
    landing = np.eye(WIDTH, dtype=np.uint8)[:, 8 * np.arange(CHANNELS) + 4]
    if np.any(states[2][:, channel]) or np.any(states[3][:, channel] != landing):
        print("self-test FAILED: beat 0 does not land on flops 8i + 4 at shift 3")
        ok = False

    # Recover a random seed and beats from every scan-in value they produce
    rng = np.random.default_rng(7)
    length = len(states)
    seeds = [int(rng.integers(0, 2**63)) * 2 + 1, 0]
    data = [[int(v) for v in rng.integers(0, 256, length)], [0] * length]
    contents = simulate(tables, channel_beats(seeds, data, "loc", False), length, 1)
    chains, cells = np.meshgrid(np.arange(CHAINS), np.arange(length), indexing="ij")
    cube = np.column_stack([chains.ravel(), cells.ravel(), contents[0].ravel()])
    solution, rank = solve(cube_rows(tables, states, cube), cube[:, 2])
    chosen = np.concatenate([bits(seeds[0] ^ 1, WIDTH)]
                            + [bits(v, CHANNELS) for v in data[0][: length - 3]])
    if solution is None or not np.array_equal(solution, chosen):
        print(f"self-test FAILED: seed and beats not recovered (rank {rank} of {len(chosen)})")
        ok = False

    print("self-test passed" if ok else "self-test FAILED")
    return ok


# Stream files

def read_cubes(path):
    cubes = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("//"):
            continue
        fields = line.split()
        if len(fields) != 4 or not all(f.isdigit() for f in fields):
            sys.exit(f"error: {path}:{number}: expected <load> <chain> <cell> <value>")
        load, chain, cell, value = map(int, fields)
        if value > 1:
            sys.exit(f"error: {path}:{number}: care bit value must be 0 or 1")
        cubes.setdefault(load, []).append((chain, cell, value))
    return {load: np.array(care) for load, care in cubes.items()}


def write_streams(tables, args):
    length, loads = args.length, load_count(args.mode, args.patterns)
    if not 8 <= length <= 256 or (args.masks and length < 40):
        sys.exit("error: top-up needs 8 <= L <= 256, and L >= 40 with per-pattern masks")
    rng = np.random.default_rng(args.seed)
    if args.cubes:
        cubes = read_cubes(args.cubes)
    else:
        cubes = {load: random_cube(rng, args.random, length) for load in range(loads - 1)}
    for load, cube in cubes.items():
        if load >= loads or cube[:, 0].max() >= CHAINS or cube[:, 1].max() >= length:
            sys.exit(f"error: care bit of load {load} is outside the run")

    states = load_states(tables, length)
    seeds, data, misses = encode_run(tables, states, cubes, loads, args.prpg_seed, rng)
    for load, care, deficiency in misses:
        print(f"miss: load {load}, {care} care bits, rank deficiency {deficiency}")
    if misses:
        return False
    stream = channel_beats(seeds, data, args.mode, args.masks)
    contents = simulate(tables, stream, length, args.prpg_seed)
    wrong = sum(failed_bits(contents, load, cube) for load, cube in cubes.items())
    if wrong:
        print(f"forward check FAILED: {wrong} wrong care bits")
        return False

    command = " ".join(["scripts/encode_cubes.py"]
                       + [a.replace(str(ROOT) + "/", "") for a in sys.argv[1:]])
    folder = Path(args.write)
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / f"{args.name}.beats", "w") as out:
        out.write(f"// {command}\n")
        out.write(f"{length} {args.patterns} {MODES[args.mode]} {int(args.masks)} "
                  f"{args.prpg_seed:016x}\n")
        out.writelines(f"{kind} {value:02x}\n" for kind, value in stream)
    with open(folder / f"{args.name}.cube", "w") as out:
        out.write(f"// {command}\n")
        for load in sorted(cubes):
            out.writelines(f"{load} {c} {i} {v}\n" for c, i, v in sorted(cubes[load].tolist()))
    print(f"wrote {args.name}.beats ({len(stream)} beats) and {args.name}.cube "
          f"({sum(len(c) for c in cubes.values())} care bits) in {folder}")
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__, epilog=FORMAT,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    option = parser.add_argument
    option("--self-test", action="store_true", help="check the model and the solver")
    option("--seed", type=int, default=1, metavar="N", help="random seed (default 1)")

    # Measurement
    option("--cubes-per-size", dest="cubes_per_size", type=int, default=40, metavar="N",
           help="random cubes per care-bit count (default 40)")
    option("--care", type=lambda s: [int(v) for v in s.split(",")], metavar="LIST",
           default=[100, 300, 450, 600], help="care-bit counts (default 100,300,450,600)")

    # Stream files
    option("--write", metavar="DIR", help="write the stream files of one run to DIR")
    option("--name", default="stream", help="stream file name (default stream)")
    option("--cubes", metavar="FILE", help="cube file to encode")
    option("--random", type=int, default=100, metavar="CARE",
           help="care bits of a random cube on every load but the final unload (default 100)")
    option("--mode", choices=MODES, default="loc", help="launch mode (default loc)")
    option("--patterns", type=int, default=1, metavar="N", help="pattern count (default 1)")
    option("--length", type=int, default=256, metavar="L", help="chain length (default 256)")
    option("--masks", action="store_true", help="per-pattern masks on")
    option("--prpg-seed", dest="prpg_seed", type=lambda s: int(s, 16), default=1, metavar="HEX",
           help="CFG_SEED in hex (default 1)")
    args = parser.parse_args()

    tables = parse_tables(TABLES)
    if args.self_test:
        ok = self_test(tables)
    elif args.write:
        ok = write_streams(tables, args)
    else:
        ok = self_test(tables) and measure(tables, args)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
