#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/table.md, or run every row on a copy."""

import argparse
import concurrent.futures
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.md"
WORK = ROOT / "build" / "mutants"
PARALLEL = 4
BUILD_TIMEOUT = 900
TEST_TIMEOUT = 300
MAX_WAIVED = 2

# Fixed operator list, the first one that applies to the code of a line wins
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r">>>", ">>"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|ptr|level|busy|done|last|first|kill|eoj|"
    r"full|empty|credit|pending|outstanding|owner|bank|slot|enable|abort|"
    r"clear|flush|start|err|\bif\b|\bcase\b")
# Reset values and constant register loads make weak mutants
RESET_LOAD = re.compile(r"rst_ni|<=\s*('[01]|\d+'[bdh][0-9a-fA-F_]+)\s*;")
# Declarations, loop headers and generate choices make weak or unbuildable mutants
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|package|endpackage|localparam|"
    r"parameter|input|output|logic|typedef|genvar|end|begin|else\s*begin\s*$|"
    r"always|for\s*\(|assign\s+\w+\s*=\s*\w+\s*;\s*$|.*begin\s*:\s*\w+\s*$)")
DECLARATION = re.compile(r"^\s*(localparam|parameter|typedef)\b")
TARGET = re.compile(r"^\s*(?:assign\s+)?(\w+)\s*(?:\[[^=]*\])?\s*<?=[^=]")

# Test of a file that no row names, by file name prefix
DEFAULT_TESTS = [
    ("oyx_dma", "unit/dma"),
    ("oyx_qrd", "unit/qrd"),
    ("oyx_filt", "unit/qrd"),
    ("oyx_rsqrt", "unit/qrd"),
    ("oyx_regs", "tb/invalid_each_rule"),
    ("oyx_", "tb/mix_shapes"),
]

# Object folder of each kind of test, relative to the repository
OBJECTS = {"tb": "build/tb/rtl", "dma": "build/unit/dma/obj", "qrd": "build/unit/qrd_lanes8/obj"}

HEADER = """\
# Mutants

Every row is a deliberate one-line fault, planted for mutation testing in a
copy of the repository and never in the design. `make mutants` applies each row
to its own copy under build/mutants and runs the named test, which must fail.
Rows were drawn by `scripts/mutants.py draw`, which only appends. A row leaves
the table only when it does not build or its line is gone. A surviving mutant
that is accepted carries its reason in the waiver column. A waiver that begins
with "equivalent" is not counted as one, because eqy must prove the mutated
module equal to the original on every run instead.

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
    lhs, rhs = "", code
    # Leave the assignment operator itself alone
    match = re.match(r"^(\s*[\w\[\]\.: +\-]*?\s*<?=\s*)(?!=)(.*)$", code)
    if match and not code.lstrip().startswith(("if", "else", "case", "end")):
        lhs, rhs = match.group(1), match.group(2)
    for old, new in OPERATORS:
        hit = re.search(old, rhs)
        if hit:
            return lhs + rhs[:hit.start()] + new + rhs[hit.end():] + rest
    return None


def rtl_files():
    files = []
    for path in sorted((ROOT / "rtl").glob("oyx_*.sv")):
        head = path.read_text().splitlines()[:3]
        if path.name.endswith("_pkg.sv") or any("Generated" in h for h in head):
            continue
        files.append(path)
    return files


def design_lines(path):
    """Line numbers and text of a file, without checks and declarations."""
    lines = []
    checks_only = False
    open_assert = 0
    open_declaration = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if re.match(r"\s*`ifndef\s+SYNTHESIS", text):
            checks_only = True
        elif re.match(r"\s*`endif", text):
            checks_only = False
        if "OYX_ASSERT" in text or open_assert > 0:
            open_assert += text.count("(") - text.count(")")
            continue
        if DECLARATION.match(text) or open_declaration:
            open_declaration = ";" not in code_part(text)
            continue
        if not checks_only:
            lines.append((number, text))
    return lines


def feeds_design(text, lines):
    """False when the signal a line assigns is read only by checks."""
    target = TARGET.match(code_part(text))
    if not target or target.group(1).endswith("_o"):
        return True
    word = re.compile(rf"\b{target.group(1)}\b")
    readers = [t for _, t in lines if word.search(code_part(t))
               and not TARGET.match(code_part(t))
               and not re.match(r"\s*(logic|\w+_t|\w+_e)\b", t)]
    readers += [t for _, t in lines if TARGET.match(code_part(t))
                and word.search(code_part(t)[TARGET.match(code_part(t)).end() - 1:])]
    return bool(readers)


def candidates():
    control, data = [], []
    taken = {(r["file"], int(r["line"])) for r in read_table()}
    for path in rtl_files():
        rel = str(path.relative_to(ROOT))
        lines = design_lines(path)
        for number, text in lines:
            if (rel, number) in taken or SKIP.match(text) or RESET_LOAD.search(text):
                continue
            if mutate(text) is None or not feeds_design(text, lines):
                continue
            pool = control if CONTROL_WORDS.search(code_part(text)) else data
            pool.append(f"{rel}\t{number}")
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


def default_test(rel):
    name = Path(rel).name
    return next(test for prefix, test in DEFAULT_TESTS if name.startswith(prefix))


def draw(args):
    control, data = candidates()
    print(f"mutants: {len(control)} control and {len(data)} datapath lines")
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
            rel, number = entry.split("\t")
            text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            old, new = text.strip(), mutate(text).strip()
            table.write(f"| {next_id} | {rel} | {number} | {kind} | "
                        f"`{escape(old)}` | `{escape(new)}` | "
                        f"{default_test(rel)} | |\n")
            print(f"mutants: row {next_id} {rel}:{number} ({kind})")
            next_id += 1
    print(f"mutants: {len(picked)} rows added to {TABLE.relative_to(ROOT)}")


def kind_of(test):
    kind, _, name = test.partition("/")
    return "tb" if kind == "tb" else name


def commands(test, jobs=1):
    """Build and run commands of one test."""
    kind, _, name = test.partition("/")
    build = f"build JOBS={jobs} CXX={WORK / 'cxx'}"
    if kind == "unit" and name in OBJECTS:
        make = f"make --no-print-directory -C dv/unit/{name}"
        return f"{make} {build}", f"{make} run"
    if kind == "tb":
        args = None
        for line in (ROOT / "dv" / "tb" / "tests.txt").read_text().splitlines():
            fields = line.split("#", 1)[0].split(None, 1)
            if fields and fields[0] == name:
                args = fields[1].strip() if len(fields) > 1 else ""
                break
        if args is not None:
            make = "make --no-print-directory -C dv/tb"
            return f"{make} {build}", f"{make} -s run TEST={name} ARGS='{args}'"
    sys.exit(f"mutants: FAIL, unknown test {test}")


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns(
        "build", ".git", "__pycache__"))


def shell(command, cwd, log, timeout):
    """Run a command into a log, returning its status or None on a time-out."""
    with log.open("a") as out:
        out.write(f"$ {command}\n")
        out.flush()
        try:
            return subprocess.run(
                command, shell=True, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nmutants: timed out after {timeout} s\n")
            return None


def find_line(lines, row):
    """Index of the row's old text, at its line or, if lines moved, the nearest copy."""
    old = unquote(row["old"])
    index = int(row["line"]) - 1
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if not hits:
        return None
    return min(hits, key=lambda i: abs(i - index))


def source_files(listing):
    """SystemVerilog files of a file list, nested lists included."""
    files = []
    for line in (ROOT / listing).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line.startswith("-f "):
            files += source_files(line[3:].strip())
        elif line.endswith(".sv"):
            files.append(line)
    return files


def prove(row, target, log):
    """Prove the mutated module equal to the original with eqy, other modules boxed."""
    top = Path(row["file"]).stem
    files = source_files("rtl/oyx_sim.f")
    boxes = [name for f in files
             for name in re.findall(r"^module\s+(\w+)", (ROOT / f).read_text(), re.M)
             if name != top]
    sections = []
    for side, tree in (("gold", WORK / "base"), ("gate", target)):
        sources = " ".join(str(tree / f) for f in files)
        boxed = " ".join(f"--blackboxed-module {name}" for name in boxes)
        sections.append(f"[{side}]\nread_slang -DSYNTHESIS -I {tree / 'rtl'} {boxed} {sources} "
                        f"--top {top}\nprep -top {top}\n")
    # Try SAT first and fall back to PDR, which merges the large identical partitions
    sections.append("[strategy sat]\nuse sat\ndepth 3\ntimeout 10\n")
    sections.append("[strategy pdr]\nuse sby\nengine abc pdr\n")
    (target / "equiv.eqy").write_text("\n".join(sections))
    status = shell("TMPDIR=/tmp eqy -f -j 1 equiv.eqy", target, log, BUILD_TIMEOUT)
    if status is None:
        return "timeout"
    return "equivalent" if status == 0 and "DONE (PASS" in log.read_text() else "survived"


def run_one(row):
    """Apply a row to its own copy, then build and test it or prove it equivalent."""
    target = WORK / row["id"]
    log = WORK / "logs" / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    copy_tree(target)

    # Plant the fault
    path = target / row["file"]
    if not path.exists():
        return "gone", log
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return "gone", log
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + unquote(row["new"]) + "\n"
    path.write_text("".join(lines))

    if row.get("waiver", "").startswith("equivalent"):
        return prove(row, target, log), log

    # Reuse the harness objects of the unmutated build
    objects = OBJECTS[kind_of(row["test"])]
    (target / objects).mkdir(parents=True)
    for path in (WORK / "base" / objects).iterdir():
        if not path.name.startswith("V") and path.suffix in (".o", ".d"):
            shutil.copy2(path, target / objects)

    build, test = commands(row["test"])
    status = shell(build, target, log, BUILD_TIMEOUT)
    if status != 0:
        return ("not built" if status is not None else "timeout"), log
    status = shell(test, target, log, TEST_TIMEOUT)
    if status is None:
        return "timeout", log
    passed = status == 0 and re.search(r"^(PASS |\w+: PASS)", log.read_text(), re.M)
    if not passed:
        shutil.rmtree(target)
    return ("survived" if passed else "killed"), log


def timed(row):
    start = time.time()
    result, log = run_one(row)
    return result, log, time.time() - start


def prepare_base(rows):
    """Build every test's harness unmutated and check that each test passes."""
    base = WORK / "base"
    copy_tree(base)

    # Compile without optimization, because a mutant binary runs for seconds only
    compiler = WORK / "cxx"
    compiler.write_text('#!/bin/sh\nexec c++ "$@" -O0\n')
    compiler.chmod(0o755)
    (WORK / "logs").mkdir(parents=True, exist_ok=True)
    tests = sorted({r["test"] for r in rows if not r.get("waiver", "").startswith("equivalent")})
    builds = sorted({commands(t, jobs=2)[0] for t in tests})
    print(f"mutants: building {len(builds)} harnesses without a fault", flush=True)
    log = WORK / "logs" / "base.log"
    log.unlink(missing_ok=True)
    with concurrent.futures.ThreadPoolExecutor(PARALLEL) as pool:
        status = list(pool.map(lambda c: shell(c, base, log, BUILD_TIMEOUT), builds))
    if any(s != 0 for s in status):
        print(f"mutants: FAIL, the unmutated build failed, log {log.relative_to(ROOT)}")
        return False
    for test in tests:
        if shell(commands(test)[1], base, log, TEST_TIMEOUT) != 0:
            print(f"mutants: FAIL, {test} fails without a fault, log {log.relative_to(ROOT)}")
            return False
    print(f"mutants: {len(tests)} tests pass without a fault", flush=True)
    return True


def run(args):
    start = time.time()
    rows = read_table()
    if not rows:
        print("mutants: FAIL, dv/mutants/table.md has no rows")
        return 1
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    if not rows:
        print(f"mutants: FAIL, no rows with ids {' '.join(args.ids)}")
        return 1
    if not prepare_base(rows):
        return 1

    # Start the proofs and the slow top-level builds first
    rows.sort(key=lambda r: (not r.get("waiver", "").startswith("equivalent"),
                             kind_of(r["test"]) != "tb", int(r["id"])))
    counts = {"killed": 0, "equivalent": 0, "waived": 0, "survived": 0, "not built": 0,
              "gone": 0, "timeout": 0}
    with concurrent.futures.ThreadPoolExecutor(PARALLEL) as pool:
        jobs = {pool.submit(timed, row): row for row in rows}
        for job in concurrent.futures.as_completed(jobs):
            row = jobs[job]
            result, log, seconds = job.result()
            proof = row.get("waiver", "").startswith("equivalent")
            if result == "survived" and row.get("waiver") and not proof:
                result = "waived"
            test = "eqy" if result == "equivalent" else row["test"]
            counts[result] += 1
            print(f"{result.upper():10} mutant {row['id']:>3} {row['file']}:{row['line']} "
                  f"against {test} in {seconds:.0f} s, log {log.relative_to(ROOT)}", flush=True)

    waived = sum(1 for r in read_table()
                 if r.get("waiver") and not r["waiver"].startswith("equivalent"))
    print("mutants: " + ", ".join(f"{n} {k}" for k, n in counts.items())
          + f", {time.time() - start:.0f} s")
    if waived > MAX_WAIVED:
        print(f"mutants: FAIL, {waived} rows are waived and at most {MAX_WAIVED} may be")
    passed = counts["killed"] + counts["equivalent"] + counts["waived"]
    failed = len(rows) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or waived > MAX_WAIVED else 0


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="example: mutants.py draw --count 30 --seed 1; mutants.py run 3 7")
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="append rows to the table")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", type=int, default=1)
    p_run = sub.add_parser("run", help="apply every row and run its test")
    p_run.add_argument("ids", nargs="*", help="row ids, all rows by default")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
