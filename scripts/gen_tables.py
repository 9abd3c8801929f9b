#!/usr/bin/env python3
"""Generate rtl/pkg/pl_lbist_tables_pkg.sv, the constant tables of the data path.

Run once; the output is committed. Needs galois and numpy for the GF(2) checks.
"""
import argparse
import itertools
import random
import subprocess

import galois
import numpy as np

NUM_CHAINS = 256
PRPG_WIDTH = 64
MISR_WIDTH = 64
COMPACT_WIDTH = 16
NUM_CHANNELS = 8
SEED = 20261220

# x^64 + x^63 + x^61 + x^60 + 1
MISR_TAPS = (63, 61, 60, 0)

# Ring generator: a 64-flop ring with short feedback connections, one per sector of the ring.
# The injectors sit on flops without a feedback XOR, evenly spread.
INJECT_POS = tuple(4 + 8 * k for k in range(NUM_CHANNELS))
RING_CONNECTIONS = 5
RING_MIN_SPAN = 2
RING_MAX_SPAN = 8
RING_MAX_TERMS = 9
RING_SEARCH_SEED = 1
RING_SEARCH_TRIES = 20000


def poly_word(taps):
    word = 0
    for tap in taps:
        word |= 1 << tap
    return word


def ring_matrix(connections):
    matrix = np.zeros((PRPG_WIDTH, PRPG_WIDTH), dtype=np.int64)
    for flop in range(PRPG_WIDTH):
        matrix[flop][(flop - 1) % PRPG_WIDTH] = 1
    for source, dest in connections:
        matrix[dest][source] ^= 1
    return matrix


def ring_span(source, dest):
    distance = abs(source - dest)
    return min(distance, PRPG_WIDTH - distance)


def char_poly(matrix):
    """Characteristic polynomial of a ring whose polynomial is irreducible of full degree.

    Berlekamp-Massey on the sequence of flop 0 gives the minimal polynomial of that sequence. If
    it has degree 64, is irreducible and annihilates the matrix, it is the minimal polynomial of
    the matrix and so its characteristic polynomial. Anything else returns None.
    """
    field = galois.GF(2)
    state = np.zeros(PRPG_WIDTH, dtype=np.int64)
    state[0] = 1
    bits = []
    for _ in range(2 * PRPG_WIDTH + 8):
        bits.append(int(state[0]))
        state = (matrix @ state) & 1
    poly = galois.berlekamp_massey(field(bits))
    if poly.degree != PRPG_WIDTH or not poly.is_irreducible():
        return None
    value = np.zeros_like(matrix)
    for coeff in poly.coeffs:
        value = (value @ matrix) & 1
        if int(coeff):
            value ^= np.eye(PRPG_WIDTH, dtype=np.int64)
    if value.any():
        return None
    return poly


def ring_generator():
    rng = random.Random(RING_SEARCH_SEED)
    sector = PRPG_WIDTH // RING_CONNECTIONS
    for _ in range(RING_SEARCH_TRIES):
        connections = []
        dests = set()
        for index in range(RING_CONNECTIONS):
            while True:
                dest = (index * sector + rng.randrange(sector)) % PRPG_WIDTH
                if dest not in INJECT_POS and dest not in dests:
                    break
            span = rng.randint(RING_MIN_SPAN, RING_MAX_SPAN)
            source = (dest + span if rng.random() < 0.5 else dest - span) % PRPG_WIDTH
            dests.add(dest)
            connections.append((source, dest))
        poly = char_poly(ring_matrix(connections))
        if poly is None or len(poly.nonzero_coeffs) > RING_MAX_TERMS:
            continue
        if poly.is_primitive():
            return connections, poly
    raise SystemExit("no primitive ring generator found")


def check_ring(connections, poly):
    dests = [dest for _, dest in connections]
    if len(set(dests)) != len(dests):
        raise SystemExit("a ring flop has more than one feedback XOR")
    if set(dests) & set(INJECT_POS):
        raise SystemExit("an injector shares a flop with a feedback XOR")
    if not poly.is_primitive():
        raise SystemExit(f"ring polynomial {poly} is not primitive")


def check_primitive(width, taps):
    field = galois.GF(2)
    coeffs = [0] * (width + 1)
    coeffs[0] = 1
    for tap in taps:
        coeffs[width - tap] = 1
    poly = galois.Poly(coeffs, field=field)
    if not poly.is_primitive():
        raise SystemExit(f"polynomial {poly} is not primitive")


def rotation_class(triple):
    return min(tuple(sorted((tap + shift) % PRPG_WIDTH for tap in triple))
               for shift in range(PRPG_WIDTH))


def phase_shifter(rng):
    """Three distinct taps per chain, no two chains in the same rotation class.

    A triple that is another chain's triple moved along the ring repeats that chain's stimulus a
    few shifts later wherever no XOR lies between the two, which makes opposite care bits on the
    two chains impossible to encode.
    """
    taps = []
    used = set()
    while len(taps) < NUM_CHAINS:
        triple = tuple(sorted(rng.sample(range(PRPG_WIDTH), 3)))
        shape = rotation_class(triple)
        if shape in used:
            continue
        used.add(shape)
        taps.append(triple)
    return taps


def compactor_columns(rng):
    per_output = NUM_CHAINS * 3 // COMPACT_WIDTH
    triples = list(itertools.combinations(range(COMPACT_WIDTH), 3))
    for _ in range(1000):
        rng.shuffle(triples)
        load = [0] * COMPACT_WIDTH
        chosen = []
        for triple in triples:
            if all(load[bit] < per_output for bit in triple):
                chosen.append(triple)
                for bit in triple:
                    load[bit] += 1
            if len(chosen) == NUM_CHAINS:
                return chosen
    raise SystemExit("no balanced column set found")


def emit(path, ring, ring_poly, ps_taps, columns):
    lines = [
        "// Generated by scripts/gen_tables.py; do not edit by hand.",
        "package pl_lbist_tables_pkg;",
        "",
        "  import pl_lbist_pkg::*;",
        "",
        "  // Ring generator feedback connections, source flop to destination flop",
        f"  localparam int unsigned RING_FB_NUM = {len(ring)};",
        "  localparam logic [RING_FB_NUM-1:0][PRPG_IDX_W-1:0] RING_FB_SRC = '{",
    ]
    lines += [f"    6'd{src}{',' if i else ''}" for i, (src, _) in reversed(list(enumerate(ring)))]
    lines += [
        "  };",
        "  localparam logic [RING_FB_NUM-1:0][PRPG_IDX_W-1:0] RING_FB_DST = '{",
    ]
    lines += [f"    6'd{dst}{',' if i else ''}" for i, (_, dst) in reversed(list(enumerate(ring)))]
    ring_terms = sum(1 << int(deg) for deg in ring_poly.nonzero_degrees if deg < PRPG_WIDTH)
    lines += [
        "  };",
        "",
        "  // Characteristic polynomial of the ring, for reference only: the RTL steps the ring from",
        "  // the connection table, so the constant is unused there.",
        f"  // {ring_poly}",
        "  /* verilator lint_off UNUSEDPARAM */",
        f"  localparam logic [PRPG_WIDTH-1:0] RING_CHAR_POLY = 64'h{ring_terms:016x};",
        "  /* verilator lint_on UNUSEDPARAM */",
        "",
        "  // MISR feedback polynomial, bit i is the coefficient of x^i (x^64 implied)",
        f"  localparam logic [MISR_WIDTH-1:0] MISR_POLY = 64'h{poly_word(MISR_TAPS):016x};",
        "",
        "  // Generator flops that take the channel bits in top-up mode",
        "  localparam logic [NUM_CHANNELS-1:0][PRPG_IDX_W-1:0] INJECT_POS = '{",
    ]
    lines += [f"    6'd{pos}{',' if i else ''}" for i, pos in reversed(list(enumerate(INJECT_POS)))]
    lines += [
        "  };",
        "",
        "  // Phase shifter, three generator bits per chain",
        "  localparam logic [NUM_CHAINS-1:0][2:0][PRPG_IDX_W-1:0] PS_TAPS = '{",
    ]
    for chain in reversed(range(NUM_CHAINS)):
        a, b, c = ps_taps[chain]
        sep = "," if chain else ""
        lines.append(f"    '{{6'd{c}, 6'd{b}, 6'd{a}}}{sep}  // chain {chain}")
    lines += [
        "  };",
        "",
        "  // Compactor, one distinct weight-3 column per chain",
        "  localparam logic [NUM_CHAINS-1:0][COMPACT_WIDTH-1:0] COMPACT_COLS = '{",
    ]
    for chain in reversed(range(NUM_CHAINS)):
        word = sum(1 << bit for bit in columns[chain])
        sep = "," if chain else ""
        lines.append(f"    16'h{word:04x}{sep}  // chain {chain}")
    lines += ["  };", "", "endpackage", ""]
    with open(path, "w", encoding="ascii") as out:
        out.write("\n".join(lines))
    subprocess.run(["verible-verilog-format", "--inplace", path], check=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    args = parser.parse_args()
    ring, ring_poly = ring_generator()
    check_ring(ring, ring_poly)
    check_primitive(MISR_WIDTH, MISR_TAPS)
    print(f"ring polynomial {ring_poly}")
    print(f"ring feedback XORs {len(ring)}, connections {ring}")
    print(f"longest feedback span {max(ring_span(src, dst) for src, dst in ring)} flops")
    # Each table draws from its own stream, so a change to one leaves the other alone
    emit(args.output, ring, ring_poly, phase_shifter(random.Random(SEED)),
         compactor_columns(random.Random(SEED + 1)))


if __name__ == "__main__":
    main()
