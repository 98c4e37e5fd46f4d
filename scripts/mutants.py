#!/usr/bin/env python3
"""RTL mutation runner."""

import argparse
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.md"
WORK = ROOT / "build" / "mutants"
TIMEOUT = 3600
MAX_WAIVED = 2

# Fixed operator list, tried in order on the code part of a line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("!", ""),
    ("'0", "'1"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|ptr|level|busy|done|last|first|kill|eoj|"
    r"full|empty|credit|pending|outstanding|owner|bank|slot|enable|abort|"
    r"clear|flush|start|\bif\b|\bcase\b")
# Reset values and constant register loads make weak mutants
RESET_LOAD = re.compile(r"rst_ni|<=\s*('[01]|\d+'[bdh][0-9a-fA-F_]+)\s*;")
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|package|endpackage|localparam|"
    r"parameter|input|output|logic|typedef|genvar|end|begin|else\s*begin\s*$|"
    r"always|assign\s+\w+\s*=\s*\w+\s*;\s*$)")

HEADER = """\
# Mutants

Drawn by scripts/mutants.py draw, which appends rows and never rewrites them.
Every row is a deliberate one-line fault for mutation testing and is never part
of the design. A row leaves the table only when it does not build or its line
is gone. The waiver column gives the reason for a surviving mutant that is
accepted.

| id | file | line | kind | old text | new text | test | waiver |
|---|---|---|---|---|---|---|---|
"""


def escape(text):
    return text.replace("|", "\\|")


def split_row(line):
    cells = re.split(r"(?<!\\)\|", line.strip())[1:-1]
    return [c.strip().replace("\\|", "|") for c in cells]


def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for line in TABLE.read_text().splitlines():
        if not line.startswith("| ") or line.startswith("| id "):
            continue
        cells = split_row(line)
        rows.append(dict(zip(
            ["id", "file", "line", "kind", "old", "new", "test", "waiver"],
            cells)))
    return rows


def unquote(cell):
    return cell[1:-1] if cell.startswith("`") and cell.endswith("`") else cell


def code_part(text):
    return text.split("//", 1)[0]


def mutate(text):
    """Return the line with the first applicable operator applied, or None."""
    code = code_part(text)
    rest = text[len(code):]
    lhs, sep, rhs = "", "", code
    # Leave the assignment operator itself alone
    match = re.match(r"^(\s*[\w\[\]\.: +\-]*?\s*<?=\s*)(?!=)(.*)$", code)
    if match and not code.lstrip().startswith(("if", "else", "case", "end")):
        lhs, rhs = match.group(1), match.group(2)
    for old, new in OPERATORS:
        if old == "!":
            hit = re.search(r"!(?!=)", rhs)
            if hit:
                return lhs + rhs[:hit.start()] + rhs[hit.end():] + rest
            continue
        if old in rhs:
            return lhs + rhs.replace(old, new, 1) + rest
    return None


def candidates(units):
    control, data = [], []
    taken = {(r["file"], int(r["line"])) for r in read_table()}
    for unit in units:
        files = sorted((ROOT / "rtl").glob(f"oyx_{unit}.sv"))
        files += sorted((ROOT / "rtl").glob(f"oyx_{unit}_*.sv"))
        files = [f for f in files if not f.name.endswith("_pkg.sv")]
        if not files:
            sys.exit(f"mutants: no RTL for unit {unit}")
        for path in files:
            rel = str(path.relative_to(ROOT))
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if (rel, number) in taken or SKIP.match(text):
                    continue
                if "OYX_ASSERT" in text or RESET_LOAD.search(text):
                    continue
                if mutate(text) is None:
                    continue
                pool = control if CONTROL_WORDS.search(code_part(text)) else data
                pool.append(f"{unit}\t{rel}\t{number}")
    return control, data


def shuf(lines, count, seed):
    """Draw count lines with shuf, fed by a random source fixed by the seed."""
    if count <= 0 or not lines:
        return []
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random_source_{seed}"
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True,
        check=True)
    return result.stdout.splitlines()


def draw(args):
    tests = {}
    for spec in args.units:
        unit, _, test = spec.partition(":")
        if not test:
            sys.exit(f"mutants: give a test for unit {unit}, as {unit}:unit/{unit}")
        tests[unit] = test
    control, data = candidates(tests)
    half = args.count // 2
    picked = [(c, "control") for c in shuf(control, args.count - half, args.seed)]
    picked += [(d, "data") for d in shuf(data, half, args.seed + 1)]
    rows = read_table()
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    if not TABLE.exists():
        TABLE.parent.mkdir(parents=True, exist_ok=True)
        TABLE.write_text(HEADER)
    with TABLE.open("a") as table:
        for entry, kind in picked:
            unit, rel, number = entry.split("\t")
            text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            old, new = text.strip(), mutate(text).strip()
            table.write(f"| {next_id} | {rel} | {number} | {kind} | "
                        f"`{escape(old)}` | `{escape(new)}` | {tests[unit]} | |\n")
            print(f"mutants: row {next_id} {rel}:{number} ({kind})")
            next_id += 1
    print(f"mutants: {len(picked)} rows added to {TABLE.relative_to(ROOT)}")


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns(
        "build", ".git", "__pycache__"))


def test_command(test):
    kind, _, name = test.partition("/")
    if kind == "unit":
        return f"make --no-print-directory -C dv/unit/{name} test"
    if kind == "tb":
        args = ""
        for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines():
            fields = line.split("#", 1)[0].split(None, 1)
            if fields and fields[0] == name:
                args = fields[1] if len(fields) > 1 else ""
        return (f"make --no-print-directory -C dv/tb build && make -s "
                f"--no-print-directory -C dv/tb run TEST={name} ARGS='{args}'")
    sys.exit(f"mutants: unknown test {test}")


def run_one(row):
    target = WORK / row["id"]
    copy_tree(target)
    path = target / row["file"]
    if not path.exists():
        return "gone"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    old, new = unquote(row["old"]), unquote(row["new"])
    if index >= len(lines) or lines[index].strip() != old:
        return "gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))

    # Check that the mutant builds before its test runs
    build = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "-f", "rtl/oyx_sim.f", "--top-module", path.stem],
        cwd=target, capture_output=True, text=True)
    if build.returncode != 0:
        return "not built"

    log = target / "mutant.log"
    with log.open("w") as out:
        try:
            status = subprocess.run(
                test_command(row["test"]), shell=True, cwd=target,
                stdout=out, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                timeout=TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return "killed"
    return "killed" if status != 0 else "survived"


def run(args):
    rows = read_table()
    if not rows:
        sys.exit("mutants: FAIL, dv/mutants/table.md has no rows")
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    counts = {"killed": 0, "survived": 0, "waived": 0, "not built": 0, "gone": 0}
    for row in rows:
        print(f"mutants: row {row['id']} {row['file']}:{row['line']} "
              f"against {row['test']}", flush=True)
        result = run_one(row)
        if result == "survived" and row.get("waiver"):
            result = "waived"
        counts[result] += 1
        print(f"{result.upper()} mutant {row['id']}", flush=True)
    print(", ".join(f"{n} {k}" for k, n in counts.items()))
    waived = sum(1 for r in read_table() if r.get("waiver"))
    failed = counts["survived"] or counts["not built"] or counts["gone"]
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows are waived, at most {MAX_WAIVED} may be")
        failed = True
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(
        description="Draw one-line RTL faults into dv/mutants/table.md, or "
        "apply each row to a copy under build/mutants and run its test.",
        epilog="example: mutants.py draw --count 30 dma:unit/dma job:tb/smoke")
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="append rows to the table")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=1)
    p_draw.add_argument("units", nargs="+", help="unit:test, e.g. dma:unit/dma")
    p_run = sub.add_parser("run", help="apply every row and run its test")
    p_run.add_argument("ids", nargs="*", help="row ids, all rows by default")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
