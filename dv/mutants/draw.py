#!/usr/bin/env python3
# ==============================================================================
# draw.py : draw one-line RTL mutants into mutants.tsv
# ==============================================================================
"""Draw one-line RTL mutants with shuf and append them to mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
RTL = ROOT / "rtl"
DV = ROOT / "dv"
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"

DEFAULT_SEED = 11
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "outcome"]

# ==============================================================================
# Shares, classes and tests
# ==============================================================================

# Rows per unit as (control, data), 15 of each over the eleven units
SHARES = {
    "alu":     (0, 5),
    "bank":    (1, 3),
    "ingress": (1, 3),
    "egress":  (1, 3),
    "xbar":    (1, 1),
    "ctx":     (2, 0),
    "slot":    (2, 0),
    "track":   (3, 0),
    "retx":    (2, 0),
    "fault":   (1, 0),
    "csr":     (1, 0),
}

# Control lines: every line of these units, and lines naming a handshake or state
CONTROL_UNITS = {"ctx", "slot", "track", "retx", "fault", "csr"}
CONTROL_WORDS = {"valid", "ready", "state", "grant", "req", "request", "push", "pop", "stall",
                 "full", "empty", "ptr", "en", "enable", "busy"}

# Test named for each file, by longest matching prefix of the file name
TESTS = {
    "inr_alu":            "alu::test_random_full_rate",
    "inr_alu_narrow":     "alu::test_narrow_random_full_rate",
    "inr_bank":           "bank::test_hazard_stress",
    "inr_bank_word":      "bank::test_ecc_merge",
    "inr_secded":         "bank::test_ecc_merge",
    "inr_csr":            "csr::test_random_commands",
    "inr_ctx":            "pipe::test_random_traffic",
    "inr_slot":           "pipe::test_random_traffic",
    "inr_track":          "pipe::test_random_traffic",
    "inr_egress":         "egress::test_random_traffic",
    "inr_select_reg":     "egress::test_random_traffic",
    "inr_shift_queue":    "egress::test_random_traffic",
    "inr_fault":          "fault::test_queue_order",
    "inr_fault_counters": "fault::test_counters",
    "inr_ingress":        "ingress::test_random_fp32_int32",
    "inr_widen":          "ingress::test_narrow_types",
    "inr_retx":           "retx::test_retry_and_abort",
    "inr_xbar":           "xbar::test_order_and_integrity",
}

# ==============================================================================
# Operators
# ==============================================================================


def swap_arms(line):
    if line.count("?") != 1 or line.count(":") != 1 or not line.rstrip().endswith(";"):
        return []
    match = re.match(r"^(.*\?\s*)(.+?)(\s*:\s*)(.+?)(\s*;\s*)$", line)
    if not match:
        return []
    head, first, colon, second, tail = match.groups()
    return [head + second + colon + first + tail]


def invert_condition(line):
    results = []
    for match in re.finditer(r"\bif \(", line):
        start = match.end() - 1
        depth = 0
        for position in range(start, len(line)):
            depth += {"(": 1, ")": -1}.get(line[position], 0)
            if depth == 0:
                inner = line[start + 1:position]
                results.append(line[:start + 1] + "!(" + inner + ")" + line[position:])
                break
    return results


def substitute(pattern, replacement):
    def apply(line):
        return [line[:match.start()] + match.expand(replacement) + line[match.end():]
                for match in re.finditer(pattern, line)]
    return apply


def index_plus_one(line):
    return [line[:match.start(1)] + str(int(match.group(1)) + 1) + line[match.end(1):]
            for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", line)]


OPERATORS = [
    ("== to !=",          substitute(r" == ", " != ")),
    ("!= to ==",          substitute(r" != ", " == ")),
    ("&& to ||",          substitute(r" && ", " || ")),
    ("|| to &&",          substitute(r" \|\| ", " && ")),
    ("& to |",            substitute(r" & ", " | ")),
    ("| to &",            substitute(r" \| ", " & ")),
    ("+ to -",            substitute(r" \+ ", " - ")),
    ("- to +",            substitute(r" - ", " + ")),
    ("< to <=",           substitute(r" < ", " <= ")),
    ("> to >=",           substitute(r" > ", " >= ")),
    (">= to >",           substitute(r" >= ", " > ")),
    ("1'b0 to 1'b1",      substitute(r"1'b0", "1'b1")),
    ("1'b1 to 1'b0",      substitute(r"1'b1", "1'b0")),
    ("'0 to '1",          substitute(r"(?<![\w'])'0\b", "'1")),
    ("drop !",            substitute(r"!(?=[\w(])", "")),
    ("bit index + 1",     index_plus_one),
    ("invert condition",  invert_condition),
    ("swap mux arms",     swap_arms),
]

# ==============================================================================
# Candidate lines
# ==============================================================================

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|input|output|"
    r"inout|import|module|endmodule|function|task|struct|enum|for)\b|^\w+_t\b|^\}")


def read_filelist(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files += read_filelist(path.parent / line[3:].strip())
        elif line:
            files.append(line)
    return files


def unit_files():
    """A file belongs to the unit whose own file list alone names it."""
    owners = {}
    for unit in SHARES:
        for name in read_filelist(RTL / f"inr_{unit}.f"):
            owners.setdefault(name, set()).add(unit)
    return {name: units.pop() for name, units in owners.items()
            if len(units) == 1 and not name.endswith("_pkg.sv")}


def mutable_lines(path):
    lines = path.read_text().splitlines()
    in_header = in_assertions = False
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0].strip()
        if text.lstrip().startswith("module"):
            in_header = True
        if in_header:
            in_header = code != ");"
            continue
        if "Assertions" in text or code.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if code.startswith("endmodule"):
            in_assertions = False
        following = " ".join(lines[number:number + 2])
        if (in_assertions or not code or DECLARATION.match(code) or "i_rst_n" in code
                or re.search(r"\$(error|fatal|warning|info|display)", code + following)
                or "assert" in code or "`" in code or ": g_" in code):
            continue
        yield number, text


def added_lines(path, since):
    """Line numbers of the file that are new or changed since a commit."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + length))
    return numbers


def mutants_of(text):
    indent = text[:len(text) - len(text.lstrip())]
    body = text.strip()
    found = []
    for name, operator in OPERATORS:
        for new in operator(body):
            if new != body:
                found.append((name, indent + new))
    return found


def classify(unit, text):
    words = re.findall(r"[a-z]+", text.split("//")[0].lower())
    if unit in CONTROL_UNITS or CONTROL_WORDS.intersection(words):
        return "control"
    return "data"


def test_for(file_name):
    stem = file_name[:-3]
    prefix = max((key for key in TESTS if stem.startswith(key)), key=len)
    return TESTS[prefix]


def bench_has(test):
    bench, name = test.split("::")
    bench_file = DV / bench / "bench.py"
    if not bench_file.exists():
        return False
    modules = re.search(r"TEST_MODULES\s*=\s*\[(.*?)\]", bench_file.read_text(), re.S)
    for module in re.findall(r"\"(\w+)\"", modules.group(1) if modules else ""):
        source = DV / bench / f"{module}.py"
        if source.exists() and re.search(rf"^async def {name}\b", source.read_text(), re.M):
            return True
    return False

# ==============================================================================
# Table
# ==============================================================================


def header(seed):
    rule = "# " + "=" * 78
    return [
        rule,
        "# mutants.tsv : deliberate RTL faults for mutation testing",
        rule,
        "# Every row is a deliberate bug for testing the tests. run.py applies it to",
        "# a copy of rtl/ under build/mutants/ and never to the RTL itself.",
        "#",
        "# Lines were drawn by draw.py with shuf --random-source set to the first",
        f"# MiB of SHAKE-256(\"inr-mutants-{seed}\"), seed {seed}, one shuf per unit.",
        "# The fault on each line is one operator of the fixed list in draw.py,",
        "# picked by SHA-256 of the seed and the line. Control rows are the lines",
        "# of ctx, slot, track, retx, fault and csr, and elsewhere the lines that",
        "# name a handshake or state signal. All other rows are data path.",
        "# A draw with --since takes only the lines of the named units that are",
        "# new or changed since a commit, and adds --count rows per unit.",
        "#",
        "# Rows are only added. A row is removed only if it fails to build or its",
        "# line is gone. A survivor that eqy proves equivalent reads \"equivalent\",",
        "# followed after a colon by the nets left unmatched, and run.py repeats",
        "# the proof. A waived row reads \"waived: <reason>\". At most two rows",
        "# are waived.",
        "#",
        "# The outcome column holds the result of the last recorded run",
        "# (run.py --record). A row's line is found by its old text nearest to",
        "# the drawn line, and a row whose text is gone fails the run.",
        "\t".join(COLUMNS),
    ]


def read_table():
    if not TABLE.exists():
        return None, []
    seed, rows = None, []
    for line in TABLE.read_text().splitlines():
        match = re.search(r"seed (\d+)", line)
        if line.startswith("#"):
            seed = int(match.group(1)) if match and seed is None else seed
        elif line and not line.startswith("id\t"):
            row = dict(zip(COLUMNS, line.split("\t")))
            row.setdefault("outcome", "")
            rows.append(row)
    return seed, rows


def shuffled(items, seed):
    BUILD.mkdir(parents=True, exist_ok=True)
    source = BUILD / f"random_source_{seed}"
    source.write_bytes(hashlib.shake_256(f"inr-mutants-{seed}".encode()).digest(1 << 20))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def pick(seed, key, choices):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).digest()
    return choices[int.from_bytes(digest[:4], "big") % len(choices)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*")
    parser.add_argument("--seed", type=int, default=None)
    parser.add_argument("--since", default=None, help="draw only lines added since this commit")
    parser.add_argument("--count", type=int, default=0, help="rows per unit drawn with --since")
    args = parser.parse_args()

    table_seed, rows = read_table()
    seed = args.seed if args.seed is not None else (table_seed or DEFAULT_SEED)
    if table_seed is not None and seed != table_seed:
        print(f"mutants.tsv was drawn with seed {table_seed}, not {seed}")
        return 1

    owners = unit_files()
    units = sorted(args.units or SHARES)
    taken = {(row["file"], row["old"].strip()) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = []

    for unit in units:
        files = sorted(name for name, owner in owners.items() if owner == unit)
        if not files or not all(bench_has(test_for(name)) for name in files):
            print(f"{unit}: no bench with its named tests, not drawn")
            continue

        # Lines of this unit, in file order, then shuffled
        candidates = []
        for name in files:
            fresh = added_lines(RTL / name, args.since) if args.since else None
            for number, text in mutable_lines(RTL / name):
                if fresh is not None and number not in fresh:
                    continue
                if mutants_of(text) and (f"rtl/{name}", text.strip()) not in taken:
                    candidates.append(f"{name}:{number}")

        # Rows already drawn count against the share, so a rerun adds nothing.
        # A draw of new lines adds its count of rows of either class.
        need = dict(zip(("control", "data"), SHARES[unit]))
        for row in rows:
            if row["unit"] == unit:
                need[row["class"]] -= 1
        if args.since:
            need = {"control": args.count, "data": args.count}
            budget = args.count

        for item in shuffled(candidates, seed):
            name, number = item.split(":")
            text = (RTL / name).read_text().splitlines()[int(number) - 1]
            kind = classify(unit, text)
            if need[kind] <= 0:
                continue
            need[kind] -= 1
            if args.since:
                budget -= 1
                if budget <= 0:
                    need = {"control": 0, "data": 0}
            operator, new = pick(seed, f"{name}:{text.strip()}", mutants_of(text))
            added.append({
                "id": f"m{next_id:02d}", "unit": unit, "file": f"rtl/{name}", "line": number,
                "class": kind, "old": text.strip(), "new": new.strip(), "test": test_for(name),
                "status": "active", "outcome": "",
            })
            next_id += 1
            print(f"m{next_id - 1:02d} {unit:8} {kind:8} {operator:16} {name}:{number}")

        for kind, left in need.items():
            if left > 0:
                print(f"{unit}: {left} {kind} lines short")

    lines = header(seed)
    for row in rows + added:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"{len(added)} rows added, {len(rows) + len(added)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
