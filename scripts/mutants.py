#!/usr/bin/env python3
"""Draws one-line RTL mutants into the mutant table and applies a row to a copy of the tree."""

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "target", "waiver"]
DEFAULT_TABLE = "dv/mutants/mutants.tsv"
DEFAULT_SEED = "passau-lbist-mutants"

# Fault operators, each returning (start, end, replacement) for every site on a line


def op_eq(line):
    return [(m.start(), m.end(), " != ") for m in re.finditer(r" == ", line)]


def op_ne(line):
    return [(m.start(), m.end(), " == ") for m in re.finditer(r" != ", line)]


def op_plus_one(line):
    pattern = r"(?<=[\w)\]])( ?\+ ?)(\d*'[bdh])?1\b"
    return [(m.start(1), m.end(1), m.group(1).replace("+", "-"))
            for m in re.finditer(pattern, line)]


def op_minus_one(line):
    pattern = r"(?<=[\w)\]])( ?- ?)(\d*'[bdh])?1\b"
    return [(m.start(1), m.end(1), m.group(1).replace("-", "+"))
            for m in re.finditer(pattern, line)]


def op_invert_ternary(line):
    return [(m.start(), m.end(1), "!(" + m.group(1) + ")")
            for m in re.finditer(r"(?<![\w\]])([\w.]+(\[[^\]]*\])?) \?", line)]


def op_and(line):
    return [(m.start(), m.end(), " | ") for m in re.finditer(r"(?<=[\w)\]]) & (?=[\w(~!{])", line)]


def op_or(line):
    return [(m.start(), m.end(), " & ") for m in re.finditer(r"(?<=[\w)\]]) \| (?=[\w(~!{])", line)]


def op_logic_and(line):
    return [(m.start(), m.end(), " || ") for m in re.finditer(r" && ", line)]


def op_logic_or(line):
    return [(m.start(), m.end(), " && ") for m in re.finditer(r" \|\| ", line)]


def op_invert_if(line):
    sites = []
    for match in re.finditer(r"\bif \(", line):
        start = match.end() - 1
        depth = 0
        for pos in range(start, len(line)):
            if line[pos] == "(":
                depth += 1
            elif line[pos] == ")":
                depth -= 1
                if depth == 0:
                    sites.append((start, pos + 1, "(!" + line[start:pos + 1] + ")"))
                    break
    return sites


def op_const(line):
    sites = []
    for match in re.finditer(r"1'b[01]\b|(?<![\w'])'[01]\b", line):
        text = match.group(0)
        flipped = text[:-1] + ("1" if text[-1] == "0" else "0")
        sites.append((match.start(), match.end(), flipped))
    return sites


def op_drop_xor(line):
    term = r"~?[\w.]+(\[[^\]]*\])*"
    return [(m.start(), m.end(), "") for m in re.finditer(r" \^ " + term, line)]


def op_ge(line):
    return [(m.start(), m.end(), " > ") for m in re.finditer(r" >= ", line)]


def op_gt(line):
    return [(m.start(), m.end(), " >= ") for m in re.finditer(r" > ", line)]


def op_drop_not(line):
    return [(m.start(), m.end(), "") for m in re.finditer(r"(?<![\w)\]])[~!](?=[\w(])", line)]


OPERATORS = [
    ("eq_to_ne", op_eq),
    ("ne_to_eq", op_ne),
    ("plus_to_minus", op_plus_one),
    ("minus_to_plus", op_minus_one),
    ("and_to_or", op_and),
    ("or_to_and", op_or),
    ("land_to_lor", op_logic_and),
    ("lor_to_land", op_logic_or),
    ("invert_if", op_invert_if),
    ("invert_ternary", op_invert_ternary),
    ("flip_const", op_const),
    ("drop_xor_term", op_drop_xor),
    ("ge_to_gt", op_ge),
    ("gt_to_ge", op_gt),
    ("drop_not", op_drop_not),
]

SKIP_LINE = re.compile(
    r"^\s*(//|module\b|endmodule|input\b|output\b|inout\b|parameter\b|import\b|package\b"
    r"|typedef\b|logic\b|wire\b|bit\b|int\b|genvar\b|\$error|\$fatal|`)")
ALWAYS = re.compile(r"\balways(_ff|_comb|_latch)?\b")
CONTROL = re.compile(r"\bif\b|\bcase\b|<=|_nxt\b|_r\b|[=!]=|[+-] ")


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def classify(path):
    """Returns (line number, text, is_control) for each line that an operator can change."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    result = []
    depth = 0
    in_always = False
    in_verification = 0
    for number, line in enumerate(lines, start=1):
        code = code_part(line)
        opens_block = re.match(r"\s*`if", code)
        if re.match(r"\s*`ifndef SYNTHESIS", code) or (in_verification and opens_block):
            in_verification += 1
            continue
        if in_verification:
            if re.match(r"\s*`endif", code):
                in_verification -= 1
            continue
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        starts_always = bool(ALWAYS.search(code))
        if starts_always:
            in_always = True
            depth = 0
        inside = in_always
        if in_always:
            depth += opens - closes
            if depth <= 0 and (closes or (not opens and code.endswith(";"))):
                in_always = False
        if starts_always or not code or SKIP_LINE.match(line) or "\t" in line:
            continue
        if re.search(r"\b(assert|assume|cover|property)\b", code):
            continue
        following = [text.strip() for text in lines[number:number + 2]]
        if any(text.startswith(("$error", "$fatal")) for text in following):
            continue
        if not any(function(code) for _, function in OPERATORS):
            continue
        result.append((number, line, inside and bool(CONTROL.search(code))))
    return result


def mutations(line, rng):
    """Every fault the line offers, operators in random order, then sites in random order."""
    code = code_part(line)
    offered = [(name, function(code)) for name, function in OPERATORS]
    offered = [(name, sites) for name, sites in offered if sites]
    rng.shuffle(offered)
    result = []
    for name, sites in offered:
        rng.shuffle(sites)
        result += [(name, line[:start] + text + line[end:]) for start, end, text in sites]
    return result


def builds(path, number, new_text, packages):
    """Elaborates the mutated file alone with slang, so that a fault which cannot build is
    replaced at draw time instead of leaving a dead row in the table."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    lines[number - 1] = new_text
    with tempfile.TemporaryDirectory() as folder:
        copy = os.path.join(folder, os.path.basename(path))
        with open(copy, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        try:
            result = subprocess.run(["slang", "-q", "--ignore-unknown-modules", *packages, copy],
                                    capture_output=True, text=True, check=False)
        except FileNotFoundError:
            sys.exit("slang not found")
    return result.returncode == 0


def read_file_list(path):
    """RTL files and package files named by a file list."""
    files = []
    packages = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            entry = raw.split("//", 1)[0].strip()
            if not entry.endswith(".sv"):
                continue
            if "/pkg/" in entry:
                packages.append(entry)
            else:
                files.append(entry)
    return files, packages


def read_table(path):
    if not os.path.exists(path):
        return []
    rows = []
    with open(path, encoding="utf-8") as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if header != COLUMNS:
            sys.exit(f"{path}: unexpected header {header}")
        for number, raw in enumerate(handle, start=2):
            fields = raw.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}:{number}: expected {len(COLUMNS)} fields, found {len(fields)}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def seed_stream(seed, size=1 << 20):
    """A fixed byte stream for shuf --random-source, made from the seed text."""
    stream = tempfile.NamedTemporaryFile(prefix="mutant_seed_", delete=False)
    for counter in range(size // 32):
        stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    stream.close()
    return stream.name


def shuf(entries, count, source):
    if count == 0 or not entries:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split("\n")[:-1]


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    seed = args.seed if args.seed else f"{DEFAULT_SEED}:{len(rows)}"

    # Candidate lines of every unit, each file counted once
    owner = {}
    packages = []
    for spec in args.unit:
        try:
            unit, target, file_list = spec.split(":", 2)
        except ValueError:
            sys.exit(f"--unit {spec}: expected UNIT:TARGET:FILE_LIST")
        rtl_files, package_files = read_file_list(file_list)
        for path in rtl_files:
            owner.setdefault(path, (unit, target))
        packages += [path for path in package_files if path not in packages]
    pools = {True: [], False: []}
    lines = {}
    for path in sorted(owner):
        for number, text, control in classify(path):
            if (path, str(number)) in taken:
                continue
            key = f"{path}:{number}"
            lines[key] = text
            pools[control].append(key)

    # Line order from shuf, the same for the same seed
    source = seed_stream(seed)
    try:
        control = shuf(pools[True], len(pools[True]), source)
        other = shuf(pools[False], len(pools[False]), source)
    finally:
        os.unlink(source)

    # Half control logic, half elsewhere. A line whose faults all fail to build is passed over.
    rng = random.Random(seed)
    picked = []

    def take(queue, count):
        while queue and count > 0:
            key = queue.pop(0)
            path, number = key.rsplit(":", 1)
            for operator, new_text in mutations(lines[key], rng):
                if builds(path, int(number), new_text, packages):
                    picked.append((key, operator, new_text))
                    count -= 1
                    break

    take(control, (args.count + 1) // 2)
    take(other, args.count - len(picked))
    take(control, args.count - len(picked))
    if len(picked) < args.count:
        sys.exit(f"only {len(picked)} candidate lines for {args.count} mutants")

    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    new_rows = []
    for key, operator, new_text in picked:
        path, number = key.rsplit(":", 1)
        unit, target = owner[path]
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": unit, "file": path, "line": number,
            "operator": operator, "old": lines[key], "new": new_text, "target": target,
            "waiver": ""
        })
        next_id += 1

    # Existing rows stay as they are
    new_file = not os.path.exists(args.table)
    os.makedirs(os.path.dirname(args.table) or ".", exist_ok=True)
    with open(args.table, "a", encoding="utf-8") as handle:
        if new_file:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}")
    return 0


def apply(args):
    """Exit 0 when applied, 3 when the row's line no longer matches."""
    rows = {row["id"]: row for row in read_table(args.table)}
    if args.id not in rows:
        sys.exit(f"no row {args.id} in {args.table}")
    row = rows[args.id]
    path = os.path.join(args.root, row["file"])
    if not os.path.exists(path):
        print(f"{row['id']}: {row['file']} is gone")
        return 3
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        print(f"{row['id']}: {row['file']}:{row['line']} no longer reads as in the table")
        return 3
    lines[index] = row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return 0


def show(args):
    for row in read_table(args.table):
        if not args.unit or row["unit"] in args.unit:
            print("\t".join([row["id"], row["unit"], row["file"], row["target"], row["waiver"]]))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=DEFAULT_TABLE)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append newly drawn mutants to the table")
    draw_parser.add_argument("--unit", action="append", required=True,
                             help="UNIT:MAKE_TARGET:FILE_LIST, first list naming a file owns it")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", help="seed text, by default derived from the row count")
    draw_parser.set_defaults(function=draw)

    apply_parser = commands.add_parser("apply", help="apply one row to a copy of the tree")
    apply_parser.add_argument("--root", required=True)
    apply_parser.add_argument("id")
    apply_parser.set_defaults(function=apply)

    show_parser = commands.add_parser("rows", help="list id, unit, file, target and waiver")
    show_parser.add_argument("unit", nargs="*")
    show_parser.set_defaults(function=show)

    args = parser.parse_args()
    return args.function(args)


if __name__ == "__main__":
    sys.exit(main())
