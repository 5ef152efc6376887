#!/usr/bin/env python3
# ==============================================================================
# run.py : build and run the cocotb benches on Verilator
# ==============================================================================
"""Run every bench found as dv/<name>/bench.py, or the ones named.

A bench.py defines TOPLEVEL, FILELISTS (paths under rtl/), TEST_MODULES and,
where needed, EXTRA_SOURCES (paths under dv/<name>/), PARAMETERS and
BUILD_ARGS.
"""

import argparse
import copy
import importlib.util
import os
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
RTL = ROOT / "rtl"

VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-WIDTHEXPAND",
    "-Wno-WIDTHTRUNC",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "--timescale", "1ns/1ps",
    "-O2",
]


def read_filelist(path):
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += read_filelist(path.parent / line[3:].strip())
        else:
            sources.append((path.parent / line).resolve())
    return sources


def load_bench(name):
    spec = importlib.util.spec_from_file_location(f"bench_{name}", DV / name / "bench.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def known_issues():
    """Tests listed as bench::test in the README's known-issues table."""
    listed = set()
    readme = ROOT / "README.md"
    if readme.exists():
        for line in readme.read_text().splitlines():
            match = re.match(r"^\|\s*`?(\w+)::(\w+)`?\s*\|", line)
            if match:
                listed.add((match.group(1), match.group(2)))
    return listed


def count_results(name, xml_path, listed):
    passed, failed, known = [], [], []
    tree = ElementTree.parse(xml_path)
    for case in tree.iter("testcase"):
        test = case.get("name")
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        if not bad:
            passed.append(test)
        elif (name, test) in listed:
            known.append(test)
        else:
            failed.append(test)
    return passed, failed, known


def benches_with(testcase):
    names = []
    for bench_file in sorted(DV.glob("*/bench.py")):
        bench = load_bench(bench_file.parent.name)
        for module in bench.TEST_MODULES:
            source = bench_file.parent / f"{module}.py"
            if source.exists() and re.search(rf"^async def {testcase}\b", source.read_text(), re.M):
                names.append(bench_file.parent.name)
                break
    return names


def run_bench(name, testcase, seed, build_root, listed):
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = os.cpu_count() or 1
    bench = load_bench(name)
    sources = []
    for filelist in bench.FILELISTS:
        sources += read_filelist(RTL / filelist)
    sources += [DV / name / extra for extra in getattr(bench, "EXTRA_SOURCES", [])]
    unique = list(dict.fromkeys(sources))

    build_dir = (build_root / name).resolve()
    runner = get_runner("verilator")
    runner.build(
        sources=unique,
        hdl_toplevel=bench.TOPLEVEL,
        parameters=getattr(bench, "PARAMETERS", {}),
        build_args=VERILATOR_ARGS + getattr(bench, "BUILD_ARGS", []),
        build_dir=build_dir,
        always=True,
        log_file=build_dir / "build.log",
    )

    extra_env = {"PYTHONPATH": os.pathsep.join([str(DV), str(DV / name), os.environ.get("PYTHONPATH", "")])}
    sys.path[:0] = [str(DV), str(DV / name)]

    # A bench with PARALLEL set runs each test in a simulator of its own, all
    # from the one build
    wanted = testcase.split(",") if testcase else None
    if getattr(bench, "PARALLEL", False):
        shards = [
            ([module], test)
            for module in bench.TEST_MODULES
            for test in module_tests(name, [module])
            if wanted is None or test in wanted
        ]
    else:
        shards = [(list(bench.TEST_MODULES), testcase)]

    def run_shard(index, shard):
        modules, shard_testcase = shard
        test_dir = build_dir / f"run{index}"
        test_dir.mkdir(parents=True, exist_ok=True)
        results = (test_dir / "results.xml").resolve()
        results.unlink(missing_ok=True)
        try:
            copy.deepcopy(runner).test(
                test_module=",".join(modules),
                hdl_toplevel=bench.TOPLEVEL,
                testcase=shard_testcase,
                seed=seed,
                build_dir=build_dir,
                test_dir=test_dir,
                results_xml=str(results),
                extra_env=extra_env,
                log_file=test_dir / "test.log",
            )
        except Exception as error:
            print(f"{name}: simulation ended early: {error}")
        return count_results(name, results, listed) if results.exists() else ([], [], [])

    passed, failed, known = [], [], []
    with ThreadPoolExecutor(max_workers=min(len(shards), os.cpu_count() or 1) or 1) as pool:
        for shard_passed, shard_failed, shard_known in pool.map(run_shard, range(len(shards)), shards):
            passed += shard_passed
            failed += shard_failed
            known += shard_known

    # A test that never reported, for example after an assertion stopped the
    # simulator, counts as failed
    for test in expected_tests(bench, name, testcase):
        if test not in passed + failed + known:
            (known if (name, test) in listed else failed).append(test)
    return passed, failed, known


def module_tests(name, modules):
    tests = []
    for module in modules:
        source = (DV / name / f"{module}.py").read_text()
        tests += re.findall(r"^@cocotb\.test\([^\n]*\)\s*\n(?:@[^\n]*\n)*async def (\w+)", source, re.M)
    return tests


def expected_tests(bench, name, testcase):
    tests = module_tests(name, bench.TEST_MODULES)
    if testcase:
        tests = [test for test in tests if test in testcase.split(",")]
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--seed", default=None)
    parser.add_argument("--build", default=str(ROOT / "build" / "sim"))
    parser.add_argument("--jobs", type=int, default=4, help="benches run at once")
    args = parser.parse_args()

    if args.benches:
        names = args.benches
    elif args.testcase:
        names = benches_with(args.testcase)
    else:
        names = sorted(p.parent.name for p in DV.glob("*/bench.py"))
    if not names:
        print("no bench found")
        return 1

    listed = known_issues()
    total_passed = total_failed = 0
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {
            name: pool.submit(run_bench, name, args.testcase, args.seed, Path(args.build), listed)
            for name in names
        }
        for name, future in futures.items():
            try:
                passed, failed, known = future.result()
            except Exception as error:
                print(f"{name}: build or run failed: {error}")
                passed, failed, known = [], ["(build)"], []
            for test in failed:
                print(f"FAILED {name}::{test}")
            for test in known:
                print(f"KNOWN ISSUE {name}::{test} failed as listed in the README")
            print(f"{name}: {len(passed)} passed, {len(failed)} failed, {len(known)} known issues")
            total_passed += len(passed)
            total_failed += len(failed)

    print(f"{total_passed} passed, {total_failed} failed")
    if total_passed == 0:
        return 1
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
