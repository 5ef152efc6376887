#!/usr/bin/env python3
# ==============================================================================
# report.py : line and branch coverage of the RTL
# ==============================================================================
"""Merge the Verilator coverage data of every test and report it by unit.

Verilator 5.052 built with --coverage-line writes two types of point into
coverage.dat, and both are counted here as Verilator types them:

line    Points of type "line" (page v_line/<module>). One sits at the entry of
        each procedural block (comment "block") and one on each case item
        ("case"). Verilator also types the arms of some if chains as line
        points: the first arm of an if whose else holds another if
        ("elsif"), and the arms of an inner if that ends in a plain else
        ("if", "else").
branch  Points of type "branch" (page v_branch/<module>). There is one on each
        arm of an if ("if", "else") and on each arm of a conditional
        operator ("cond_then", "cond_else"). An if without an else still has
        its else point, which counts the evaluations that took no arm.

A point is one place in the source (file, line, column, type and comment).
Its count is summed over every instance and every test, so a point is hit
when any instance reached it in any test. The line figure is the share of
line points hit, and the branch figure the share of branch points hit, over
the files in rtl/ less the points that dv/coverage/exclusions.txt removes.
Points in testbench sources are not counted. Only runs whose tests all
passed are merged, because a failing test shows that code ran but not that
it worked. The runs left out are listed with their failing tests.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0
TYPES = ("line", "branch")

# Units in the order of the design description, by file name
UNITS = [
    ("inr_alu",     ["inr_alu*"]),
    ("inr_bank",    ["inr_bank*"]),
    ("inr_ingress", ["inr_ingress*", "inr_widen"]),
    ("inr_xbar",    ["inr_xbar*"]),
    ("inr_egress",  ["inr_egress*", "inr_select_reg", "inr_shift_queue"]),
    ("inr_ctx",     ["inr_ctx"]),
    ("inr_slot",    ["inr_slot*"]),
    ("inr_track",   ["inr_track*"]),
    ("inr_retx",    ["inr_retx*"]),
    ("inr_fault",   ["inr_fault*"]),
    ("inr_csr",     ["inr_csr"]),
    ("inr_top",     ["inr_top"]),
    ("shared",      ["inr_fifo", "inr_skid", "inr_ram_1r1w", "inr_secded_*", "inr_pkg"]),
    ("macros",      ["fakeregfile_*"]),
]

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01]*)+)' (\d+)$")


class ParseError(Exception):
    pass


# ==============================================================================
# Coverage data
# ==============================================================================


def read_points(path, points):
    """Add the counts of one coverage.dat to points, keyed by source place."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or lines[0] != HEADER:
        raise ParseError(f"{path}: first line is not {HEADER!r}")
    for number, text in enumerate(lines[1:], start=2):
        match = POINT.match(text)
        if not match:
            raise ParseError(f"{path}:{number}: not a coverage point: {text[:80]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        missing = [key for key in ("f", "l", "t", "o", "page") if key not in fields]
        if missing:
            raise ParseError(f"{path}:{number}: point without {', '.join(missing)}")
        if fields["t"] not in TYPES or not fields["page"].startswith(f"v_{fields['t']}/"):
            raise ParseError(f"{path}:{number}: point type {fields['t']} on page {fields['page']}")
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields["o"])
        points[key] = points.get(key, 0) + int(match.group(2))


def failed_tests(run):
    """Tests of a run that failed, or None when the run left no results."""
    results = run / "results.xml"
    if not results.exists():
        return None
    failed = []
    for case in ElementTree.parse(results).iter("testcase"):
        if any(case.find(tag) is not None for tag in ("failure", "error", "skipped")):
            failed.append(case.get("name"))
    return failed


def data_files(build):
    """coverage.dat of every passing test run by bench, and the runs left out with why."""
    found, left_out, benches = {}, [], set()
    for bench in sorted(path for path in build.iterdir() if path.is_dir()):
        for run in sorted(bench.glob("run*")):
            benches.add(bench.name)
            data = run / "coverage.dat"
            failed = failed_tests(run)
            if not data.exists():
                left_out.append((run, "no coverage data"))
            elif failed is None:
                left_out.append((run, "no test results"))
            elif failed:
                left_out.append((run, "failed " + ", ".join(failed)))
            else:
                found.setdefault(bench.name, []).append(data)
    return found, left_out, benches


# ==============================================================================
# Exclusions
# ==============================================================================


class Exclusion:
    """One entry: a file glob, then what it takes from the file, then why.

    The second field is "*" for the whole file, "within" and a pattern of
    the line that opens a preprocessor block, "function" and the name of a
    function for its body, or else a pattern of the point's own line.
    """

    def __init__(self, glob, pattern, reason):
        self.glob = glob
        self.text = pattern
        self.reason = reason
        self.kind, _, argument = pattern.partition(" ")
        if pattern == "*":
            self.kind, self.pattern = "file", None
        elif self.kind == "within":
            self.pattern = re.compile(argument)
        elif self.kind == "function":
            self.pattern = re.compile(rf"\bfunction\b.*\b{re.escape(argument)}\s*\(")
        else:
            self.kind, self.pattern = "line", re.compile(pattern)


def read_exclusions(path):
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 3 or not all(parts):
            raise ParseError(f"{path}:{number}: expected 'file | pattern | reason'")
        entries.append(Exclusion(*parts))
    return entries


class Sources:
    def __init__(self):
        self.cache = {}
        self.blocks = {}

    def lines(self, name):
        if name not in self.cache:
            path = ROOT / name
            if not path.exists():
                raise ParseError(f"{name}: coverage point in a file that the tree does not have")
            self.cache[name] = path.read_text().splitlines()
        return self.cache[name]

    def line(self, name, number):
        text = self.lines(name)
        if not 0 < number <= len(text):
            raise ParseError(f"{name}:{number}: point on a line that the source does not have")
        return text[number - 1]

    def within(self, name, number, opening):
        """Whether the line lies inside a block opened by a line that matches opening."""
        key = (name, opening.pattern)
        if key not in self.blocks:
            inside, depth = set(), []
            for index, text in enumerate(self.lines(name), start=1):
                directive = text.strip()
                if directive.startswith(("`ifdef", "`ifndef")):
                    depth.append(bool(opening.search(directive)))
                elif directive.startswith(("`else", "`elsif")) and depth:
                    depth[-1] = False
                elif directive.startswith("`endif") and depth:
                    depth.pop()
                elif any(depth):
                    inside.add(index)
            self.blocks[key] = inside
        return number in self.blocks[key]

    def in_function(self, name, number, opening):
        """Whether the line lies in the body of a function whose first line matches opening."""
        key = (name, opening.pattern)
        if key not in self.blocks:
            inside, open_now = set(), False
            for index, text in enumerate(self.lines(name), start=1):
                if opening.search(text):
                    open_now = True
                elif re.search(r"\bendfunction\b", text):
                    open_now = False
                if open_now:
                    inside.add(index)
            self.blocks[key] = inside
        return number in self.blocks[key]


def excluded_by(key, entries, sources):
    name, number = key[0], key[1]
    for index, entry in enumerate(entries):
        if not fnmatch.fnmatch(name, entry.glob):
            continue
        if entry.kind == "file":
            return index
        if entry.kind == "within" and sources.within(name, number, entry.pattern):
            return index
        if entry.kind == "function" and sources.in_function(name, number, entry.pattern):
            return index
        if entry.kind == "line" and entry.pattern.search(sources.line(name, number)):
            return index
    return None


# ==============================================================================
# Figures
# ==============================================================================


def unit_of(name):
    stem = Path(name).stem
    for unit, globs in UNITS:
        if any(fnmatch.fnmatch(stem, glob) for glob in globs):
            return unit
    return "other"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(points):
    figures = {kind: [0, 0] for kind in TYPES}
    for (_, _, _, kind, _), count in points.items():
        figures[kind][0] += count > 0
        figures[kind][1] += 1
    return figures


def row(name, figures, width=12):
    cells = []
    for kind in TYPES:
        hit, total = figures[kind]
        cells.append(f"{hit:>7} / {total:<7} {percent(hit, total):6.1f}%")
    return f"{name:<{width}} " + "   ".join(cells)


def annotate(files, out):
    """Merged data and annotated sources from verilator_coverage."""
    merged = out / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged), *map(str, files)]
    subprocess.run(command, check=True, cwd=ROOT, stdout=subprocess.DEVNULL)
    command = ["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-points",
               "--annotate-min", "1", str(merged)]
    subprocess.run(command, check=True, cwd=ROOT, stdout=subprocess.DEVNULL)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "cov"),
                        help="folder of the coverage builds, one subfolder per bench")
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--exclusions", default=str(EXCLUSIONS))
    parser.add_argument("--target", type=float, default=TARGET,
                        help="least line and branch figure over the whole design, in percent")
    parser.add_argument("--benches", nargs="*", default=None,
                        help="benches whose data must be present (default: every dv/<name>/bench.py)")
    args = parser.parse_args()
    build, out = Path(args.build), Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    try:
        if not build.is_dir():
            raise ParseError(f"no coverage build folder {build}")
        found, left_out, ran = data_files(build)
        benches = args.benches
        if benches is None:
            benches = sorted(path.parent.name for path in (ROOT / "dv").glob("*/bench.py"))
        absent = [bench for bench in benches if bench not in ran]
        if absent:
            raise ParseError(f"no test run of bench {', '.join(absent)}")

        # Without a passing run, the points that only this bench reaches
        # would drop out of the totals instead of counting as not hit
        empty = [bench for bench in benches if bench not in found]
        if empty:
            raise ParseError(f"no passing test run of bench {', '.join(empty)}")
        points = {}
        for files in found.values():
            for path in files:
                read_points(path, points)
        entries = read_exclusions(Path(args.exclusions))
        sources = Sources()

        design, used = {}, [0] * len(entries)
        for key, count in points.items():
            if not key[0].startswith("rtl/"):
                continue
            index = excluded_by(key, entries, sources)
            if index is None:
                design[key] = count
            else:
                used[index] += 1
        stale = [entries[index] for index, count in enumerate(used) if not count]
        if stale:
            raise ParseError("exclusions that match no point: "
                             + "; ".join(f"{entry.glob} | {entry.text}" for entry in stale))
    except (ParseError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage report failed: {error}")
        return 1

    # Unit table, then the whole design
    tests = sum(len(files) for files in found.values())
    lines = [f"Line and branch coverage of rtl/, merged over the {tests} passing test runs of "
             f"{len(found)} benches", ""]
    lines.append(f"{'unit':<12} {'line points hit':>20}        {'branch points hit':>20}")
    by_unit = {}
    for key, count in design.items():
        by_unit.setdefault(unit_of(key[0]), {})[key] = count
    for unit in [name for name, _ in UNITS] + ["other"]:
        if unit in by_unit:
            lines.append(row(unit, tally(by_unit[unit])))
    whole = tally(design)
    lines.append(row("design", whole))
    lines.append("")
    for entry, count in zip(entries, used):
        lines.append(f"excluded {count:5} points: {entry.glob} | {entry.text}")
    for run, reason in left_out:
        lines.append(f"left out {run.relative_to(build)}: {reason}")

    # Per file and every point not hit, for the annotated sources
    per_file = [f"{'file':<34} {'line points hit':>20}        {'branch points hit':>20}"]
    for name in sorted({key[0] for key in design}):
        per_file.append(row(name, tally({key: count for key, count in design.items() if key[0] == name}),
                            34))
    (out / "files.txt").write_text("\n".join(per_file) + "\n")
    unhit = [f"{name}:{number} {kind} {comment}"
             for (name, number, _, kind, comment), count in sorted(design.items()) if not count]
    (out / "unhit.txt").write_text("\n".join(unhit) + "\n")
    try:
        annotate([path for files in found.values() for path in files], out)
    except (subprocess.CalledProcessError, OSError) as error:
        print(f"coverage report failed: verilator_coverage: {error}")
        return 1

    failed = [kind for kind in TYPES if percent(*whole[kind]) < args.target]
    for kind in failed:
        lines.append(f"FAILED {kind} coverage {percent(*whole[kind]):.1f}% is below {args.target:.1f}%")
    if not failed:
        lines.append(f"PASSED line and branch coverage at or above {args.target:.1f}%")
    text = "\n".join(lines)
    (out / "summary.txt").write_text(text + "\n")
    print(text)
    print(f"per file in {out / 'files.txt'}, points not hit in {out / 'unhit.txt'}, "
          f"annotated sources in {out / 'annotated'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
