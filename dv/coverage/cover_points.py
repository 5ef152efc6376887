#!/usr/bin/env python3
# ==============================================================================
# cover_points.py : merged cover points of the top-level tests
# ==============================================================================
"""Merge the cover points that each passing top-level test wrote and name
every bin that no test hit. Fails if a bin is not hit, if a test run left no
file, or if the merged database lacks a point or bin that dv/env/coverage.py
defines. Failing tests are left out and listed, as in the line coverage."""

import argparse
import importlib.util
import sys
from pathlib import Path
from xml.etree import ElementTree

from cocotb_coverage.coverage import merge_coverage
from report import failed_tests

ROOT = Path(__file__).resolve().parent.parent.parent
DV = ROOT / "dv"
BENCH = "top"
FILE = "cover_points.xml"


def load_points():
    """The bin table of dv/env/coverage.py, loaded without the env package."""
    sys.path.insert(0, str(DV))
    spec = importlib.util.spec_from_file_location("cover_definitions", DV / "env" / "coverage.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.ROOT_NAME, module.POINTS


def merged_bins(path, root_name):
    """{point: {bin label: hits}} from a merged database."""
    points = {}
    prefix = f"top.{root_name}."
    for element in ElementTree.parse(path).getroot().iter():
        if "bin" not in element.attrib:
            continue
        name = element.attrib["abs_name"].rsplit(".", 1)[0]
        if not name.startswith(prefix):
            raise ValueError(f"bin {element.attrib['abs_name']} outside {prefix}")
        label = element.attrib["bin"]
        points.setdefault(name[len(prefix):], {})[label] = int(element.attrib["hits"])
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "cov"))
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    args = parser.parse_args()
    runs_folder = Path(args.build) / BENCH
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    runs = sorted(runs_folder.glob("run*"))
    absent = [run.name for run in runs if not (run / FILE).exists()]
    failing = {run.name: failed_tests(run) for run in runs if (run / FILE).exists()}
    files = [run / FILE for run in runs if failing.get(run.name) == []]
    if not files:
        print(f"cover points failed: no {FILE} under {runs_folder}")
        return 1

    root_name, defined = load_points()
    merged = out / FILE
    merge_coverage(lambda text: None, str(merged), *map(str, files))
    try:
        seen = merged_bins(merged, root_name)
    except (ElementTree.ParseError, KeyError, ValueError) as error:
        print(f"cover points failed: {merged}: {error}")
        return 1

    lines = [f"Cover points merged over the {len(files)} passing top-level test runs", ""]
    lines.append(f"{'point':<16} {'bins hit':>12}")
    problems, unhit = [], []
    total_hit = total = 0
    for point, bins in defined.items():
        hits = seen.get(point)
        if hits is None:
            problems.append(f"point {point} is not in the merged database")
            continue
        extra = sorted(set(hits) - set(bins))
        lost = [label for label in bins if label not in hits]
        if extra or lost:
            problems.append(f"point {point} has bins {extra} and lacks {lost}")
        hit = sum(1 for label in bins if hits.get(label, 0) > 0)
        lines.append(f"{point:<16} {hit:>5} / {len(bins):<5}")
        unhit += [f"{point}.{label}" for label in bins if hits.get(label, 0) == 0]
        total_hit += hit
        total += len(bins)
    lines.append(f"{'all':<16} {total_hit:>5} / {total:<5}")
    lines.append("")
    for run in absent:
        problems.append(f"no {FILE} from {BENCH}/{run}")
    for run, failed in sorted(failing.items()):
        if failed is None:
            problems.append(f"no test results from {BENCH}/{run}")
        elif failed:
            lines.append(f"left out {BENCH}/{run}: failed {', '.join(failed)}")
    lines += [f"NOT HIT {name}" for name in unhit]
    lines += [f"FAILED {problem}" for problem in problems]
    if unhit or problems:
        lines.append(f"FAILED {len(unhit)} of {total} bins not hit")
    else:
        lines.append(f"PASSED all {total} bins hit")
    text = "\n".join(lines)
    (out / "cover_points.txt").write_text(text + "\n")
    print(text)
    return 1 if unhit or problems else 0


if __name__ == "__main__":
    sys.exit(main())
