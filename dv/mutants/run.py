#!/usr/bin/env python3
# ==============================================================================
# run.py : apply each mutant to a copy and run its test
# ==============================================================================
"""Apply each row of mutants.tsv to a copy of the tree and run its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]


def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def call(command, folder, timeout, environment=None):
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, env=environment,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        # The simulator or prover runs in a grandchild, so the whole group goes
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, None
    return process.returncode, output


def run_test(root, test, build, seed, timeout):
    """Run one test of the tree at root and name the outcome."""
    bench, name = test.split("::")
    command = [sys.executable, str(root / "dv" / "run.py"), bench, "--testcase", name,
               "--seed", str(seed), "--build", str(build)]
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir(parents=True)
    _, output = call(command, root, timeout)
    if output is None:
        return "time-out"
    (build / "run.log").write_text(output)

    # An assertion stops the simulator, and run.py then reports a build failure,
    # so the outcome is read from the results file
    results = build / bench / "results.xml"
    if results.exists():
        for case in ElementTree.parse(results).iter("testcase"):
            if case.get("name") == name and case.find("skipped") is None:
                bad = any(case.find(tag) is not None for tag in ("failure", "error"))
                return "failed" if bad else "passed"
    bench_text = (root / "dv" / bench / "bench.py").read_text()
    toplevel = re.search(r"TOPLEVEL\s*=\s*\"(\w+)\"", bench_text).group(1)
    if not (build / bench / toplevel).exists():
        return "build error"
    return "no result"


def copy_tree(source, copy):
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv", "sw"):
        if (source / folder).exists():
            shutil.copytree(source / folder, copy / folder,
                            ignore=shutil.ignore_patterns("__pycache__", "mutants"))


def run_mutant(row, tree, seed, timeout):
    copy = BUILD / row["id"]
    copy_tree(tree, copy)

    # Edits above a row move its line, so old text found once in the file is
    # taken wherever it now is. Realignment by the formatter is ignored.
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    found = [index for index, text in enumerate(lines) if text.split() == row["old"].split()]
    drawn = int(row["line"]) - 1
    if drawn in found:
        number = drawn
    elif len(found) == 1:
        number = found[0]
    else:
        return "line gone", None
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    if row["status"].startswith("equivalent"):
        return prove(row, tree, copy, timeout), number + 1
    outcome = run_test(copy, row["test"], copy / "build", seed, timeout)
    return {"failed": "killed", "passed": "survived"}.get(outcome, outcome), number + 1


def read_filelist(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files += read_filelist(path.parent / line[3:].strip())
        elif line:
            files.append(line)
    return files


def prove(row, tree, copy, timeout):
    """Prove the mutated module equal to the original with eqy."""
    module = Path(row["file"]).stem
    files = read_filelist(tree / "rtl" / f"inr_{row['unit']}.f")
    unmatched = row["status"].partition(":")[2].split()
    sections = []
    for side, origin in (("gold", tree), ("gate", copy)):
        sources = " ".join(str(origin / "rtl" / name) for name in files)
        sections.append(f"[{side}]\nread_slang {sources} --top {module}\nprep -top {module}\n")
    sections.append(f"[match {module}]\n" + "".join(
        f"{side}-nomatch {net}\n" for net in unmatched for side in ("gold", "gate")))
    sections.append("[strategy sby]\nuse sby\nengine smtbmc\ndepth 5\n")
    (copy / "equiv.eqy").write_text("\n".join(sections))

    command = ["eqy", "-f", "equiv.eqy", "-d", "equiv"]
    returncode, output = call(command, copy, timeout, dict(os.environ, TMPDIR="/tmp"))
    if output is None:
        return "time-out"
    (copy / "equiv.log").write_text(output)
    return "equivalent" if returncode == 0 else "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = [row for row in read_rows()
            if (not args.ids or row["id"] in args.ids)
            and (not args.units or row["unit"] in args.units)]
    if not rows:
        print("no rows selected")
        return 1
    # One snapshot feeds the baselines and every mutant, so edits made to the
    # tree during a run reach none of them
    tree = BUILD / "tree"
    copy_tree(ROOT, tree)

    # Each named test must pass on the unchanged RTL before a failure counts as a kill
    tests = sorted({row["test"] for row in rows if not row["status"].startswith("equivalent")})
    with ThreadPoolExecutor(args.jobs) as pool:
        base = dict(zip(tests, pool.map(
            lambda test: run_test(tree, test, BUILD / "base" / test.replace("::", "__"),
                                  args.seed, args.timeout), tests)))
        results = list(pool.map(
            lambda row: run_mutant(row, tree, args.seed, args.timeout)
            if base.get(row["test"], "passed") == "passed" else ("no baseline", None), rows))

    # Summary
    failing = 0
    print(f"{'id':4} {'unit':8} {'class':8} {'result':22} {'test':40} line")
    for row, (result, line) in zip(rows, results):
        waived = row["status"].startswith("waived")
        note = " (waived)" if waived and result not in ("killed", "equivalent") else ""
        moved = f" (drawn at {row['line']})" if line and line != int(row["line"]) else ""
        print(f"{row['id']:4} {row['unit']:8} {row['class']:8} {result + note:22} "
              f"{row['test']:40} {row['file']}:{line or row['line']}{moved}")
        failing += result not in ("killed", "equivalent") and not waived
    killed = sum(result == "killed" for result, _ in results)
    print(f"{killed} of {len(rows)} killed, {failing} neither killed, proved equivalent nor waived")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
