#!/usr/bin/env python3
# ==============================================================================
# run.py : build and run the cocotb benches on Verilator
# ==============================================================================
"""Run every bench found as dv/<name>/bench.py, or the ones named.

A bench.py defines TOPLEVEL, FILELISTS (paths under rtl/), TEST_MODULES and,
where needed, EXTRA_SOURCES (paths under dv/<name>/), PARAMETERS, BUILD_ARGS,
PARALLEL (each test in a simulator of its own) and PUBLIC (False when a
control file among the extra sources opens the signals that the tests reach).
"""

import argparse
import copy
import heapq
import importlib.util
import os
import re
import sys
import threading
import time
import traceback
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import Verilator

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

# Scheduling order: long work first, so the top-level tests start early
BUILD_PRIORITY = {"top": 0}
SHARD_PRIORITY = 10
UNIT_PRIORITY  = 20


def default_jobs() -> int:
    if os.environ.get("JOBS"):
        return max(1, int(os.environ["JOBS"]))
    return len(os.sched_getaffinity(0))


# ==============================================================================
# Benches and results
# ==============================================================================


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


def read_results(xml_path):
    """(test, passed, seconds) for every test case in a results file."""
    cases = []
    for case in ElementTree.parse(xml_path).iter("testcase"):
        bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
        cases.append((case.get("name"), not bad, float(case.get("time") or 0.0)))
    return cases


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


def test_limits(name, modules):
    """Simulated time limit of each test in ms, the longest first when scheduling."""
    limits = {}
    for module in modules:
        source = (DV / name / f"{module}.py").read_text()
        for arguments, test in re.findall(
                r"^@cocotb\.test\(([^\n]*)\)\s*\n(?:@[^\n]*\n)*async def (\w+)", source, re.M):
            time_match = re.search(r"timeout_time\s*=\s*([\d.]+)", arguments)
            unit_match = re.search(r"timeout_unit\s*=\s*\"(\w+)\"", arguments)
            scale = {"ms": 1.0, "us": 1e-3, "ns": 1e-6}.get(unit_match.group(1) if unit_match else "ms", 1.0)
            limits[test] = float(time_match.group(1)) * scale if time_match else 0.0
    return limits


# ==============================================================================
# Verilator runner
# ==============================================================================


class BenchVerilator(Verilator):
    """Verilator runner with the bench's Python paths and build options.

    Without PUBLIC the build leaves out --public-flat-rw, so that Verilator
    keeps its optimizations, and the bench opens the signals that its tests
    reach in a control file of its own.
    """

    def __init__(self, public: bool, python_paths: list, rebuild: bool = True):
        super().__init__()
        self.public = public
        self.python_paths = python_paths
        self.rebuild = rebuild

    def _up_to_date(self) -> bool:
        binary = Path(self.build_dir) / self.hdl_toplevel
        if not binary.exists():
            return False
        sources = [Path(str(source.value)) for source in self._sources + self._verilog_sources]
        return all(source.stat().st_mtime < binary.stat().st_mtime for source in sources)

    def _build_command(self):
        if not self.rebuild and self._up_to_date():
            return []
        commands = super()._build_command()
        if not self.public:
            commands[0] = [argument for argument in commands[0] if argument != "--public-flat-rw"]
        return commands

    # The runner sets PYTHONPATH from its own sys.path, which the benches
    # running in parallel threads cannot share
    def _set_env_common(self):
        super()._set_env_common()
        self.env["PYTHONPATH"] = os.pathsep.join(self.python_paths + [self.env["PYTHONPATH"]])


# ==============================================================================
# Scheduler
# ==============================================================================


class Scheduler:
    """A fixed number of workers taking the most urgent task first."""

    def __init__(self, jobs: int):
        self.jobs = jobs
        self.heap = []
        self.count = 0
        self.pending = 0
        self.condition = threading.Condition()

    def submit(self, priority, function, *arguments):
        with self.condition:
            heapq.heappush(self.heap, (priority, self.count, function, arguments))
            self.count += 1
            self.pending += 1
            self.condition.notify()

    def _worker(self):
        while True:
            with self.condition:
                while not self.heap and self.pending:
                    self.condition.wait()
                if not self.pending:
                    return
                _, _, function, arguments = heapq.heappop(self.heap)
            try:
                function(*arguments)
            except Exception:
                traceback.print_exc()
            finally:
                with self.condition:
                    self.pending -= 1
                    self.condition.notify_all()

    def run(self):
        workers = [threading.Thread(target=self._worker) for _ in range(self.jobs)]
        for worker in workers:
            worker.start()
        for worker in workers:
            worker.join()


# ==============================================================================
# One bench
# ==============================================================================


class BenchRun:
    def __init__(self, name, testcase, seed, build_root, listed, jobs, log, rebuild=True):
        self.name = name
        self.testcase = testcase
        self.seed = seed
        self.listed = listed
        self.jobs = jobs
        self.log = log
        self.rebuild = rebuild
        self.bench = load_bench(name)
        self.build_dir = (build_root / name).resolve()
        self.runner = None
        self.build_error = None
        self.build_seconds = 0.0
        self.shard_times = []
        self.passed, self.failed, self.known = [], [], []
        self.test_times = {}
        self.start = None
        self.end = None
        self.lock = threading.Lock()
        self.shards_left = 0
        self.done = threading.Event()

    def shards(self):
        wanted = self.testcase.split(",") if self.testcase else None
        if getattr(self.bench, "PARALLEL", False):
            limits = test_limits(self.name, self.bench.TEST_MODULES)
            shards = [([module], test)
                      for module in self.bench.TEST_MODULES
                      for test in module_tests(self.name, [module])
                      if wanted is None or test in wanted]
            return sorted(shards, key=lambda shard: -limits.get(shard[1], 0.0))
        return [(list(self.bench.TEST_MODULES), self.testcase)]

    def build(self, scheduler):
        self.start = time.monotonic()
        sources = []
        for filelist in self.bench.FILELISTS:
            sources += read_filelist(RTL / filelist)
        sources += [DV / self.name / extra for extra in getattr(self.bench, "EXTRA_SOURCES", [])]
        unique = list(dict.fromkeys(sources))

        runner = BenchVerilator(getattr(self.bench, "PUBLIC", True), [str(DV), str(DV / self.name)],
                                self.rebuild)
        self.build_dir.mkdir(parents=True, exist_ok=True)
        try:
            runner.build(
                sources=unique,
                hdl_toplevel=self.bench.TOPLEVEL,
                parameters=getattr(self.bench, "PARAMETERS", {}),
                build_args=VERILATOR_ARGS + getattr(self.bench, "BUILD_ARGS", []),
                build_dir=self.build_dir,
                always=True,
                log_file=self.build_dir / "build.log",
            )
        except Exception as error:
            self.build_error = str(error)
        self.build_seconds = time.monotonic() - self.start
        self.log(f"{self.name}: build {self.build_seconds:.0f} s"
                 + (f", failed: {self.build_error}" if self.build_error else ""))
        if self.build_error:
            self.finish()
            return

        self.runner = runner
        shards = self.shards()
        self.shards_left = len(shards)
        if not shards:
            self.finish()
        priority = SHARD_PRIORITY if len(shards) > 1 else UNIT_PRIORITY
        for index, shard in enumerate(shards):
            scheduler.submit(priority, self.run_shard, index, shard)

    def run_shard(self, index, shard):
        modules, shard_testcase = shard
        test_dir = self.build_dir / f"run{index}"
        test_dir.mkdir(parents=True, exist_ok=True)
        results = (test_dir / "results.xml").resolve()
        results.unlink(missing_ok=True)
        start = time.monotonic()
        try:
            copy.deepcopy(self.runner).test(
                test_module=",".join(modules),
                hdl_toplevel=self.bench.TOPLEVEL,
                testcase=shard_testcase,
                seed=self.seed,
                build_dir=self.build_dir,
                test_dir=test_dir,
                results_xml=str(results),
                log_file=test_dir / "test.log",
            )
        except Exception as error:
            self.log(f"{self.name}: simulation ended early: {error}")
        seconds = time.monotonic() - start
        try:
            cases = read_results(results) if results.exists() else []
        except ElementTree.ParseError as error:
            self.log(f"{self.name}: unreadable {results}: {error}")
            cases = []
        with self.lock:
            for test, passed, test_seconds in cases:
                self.test_times[test] = seconds if shard_testcase and "," not in shard_testcase else test_seconds
                if passed:
                    self.passed.append(test)
                elif (self.name, test) in self.listed:
                    self.known.append(test)
                else:
                    self.failed.append(test)
            if shard_testcase and "," not in shard_testcase:
                self.log(f"{self.name}::{shard_testcase} {seconds:.0f} s")
            self.shards_left -= 1
            last = self.shards_left == 0
        if last:
            self.finish()

    def finish(self):
        self.end = time.monotonic()

        # A test that never reported, for example after an assertion stopped
        # the simulator, counts as failed
        if self.build_error:
            self.failed.append("(build)")
        else:
            for test in expected_tests(self.bench, self.name, self.testcase):
                if test not in self.passed + self.failed + self.known:
                    (self.known if (self.name, test) in self.listed else self.failed).append(test)
        self.done.set()


# ==============================================================================
# Main
# ==============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--seed", default=None)
    parser.add_argument("--build", default=str(ROOT / "build" / "sim"))
    parser.add_argument("--no-rebuild", action="store_true",
                        help="keep a build that is newer than its sources")
    parser.add_argument("--jobs", type=int, default=default_jobs(),
                        help="builds and simulators at once (JOBS, else the core count)")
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

    # The C++ compile of each build takes at most the job count
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.jobs

    print_lock = threading.Lock()

    def log(text):
        with print_lock:
            print(text, flush=True)

    listed = known_issues()
    started = time.monotonic()
    scheduler = Scheduler(args.jobs)
    runs = [BenchRun(name, args.testcase, args.seed, Path(args.build), listed, args.jobs, log,
                     rebuild=not args.no_rebuild)
            for name in names]
    for run in runs:
        scheduler.submit(BUILD_PRIORITY.get(run.name, 1), run.build, scheduler)
    scheduler.run()

    # Summary per bench, with the wall time of each test
    total_passed = total_failed = 0
    print(f"\n{'bench':10} {'build s':>8} {'wall s':>8}  result")
    for run in runs:
        if not run.done.is_set():
            run.failed.append("(did not finish)")
        wall = (run.end or run.start or started) - (run.start or started)
        for test in run.failed:
            print(f"FAILED {run.name}::{test}")
        for test in run.known:
            print(f"KNOWN ISSUE {run.name}::{test} failed as listed in the README")
        print(f"{run.name:10} {run.build_seconds:8.0f} {wall:8.0f}  "
              f"{len(run.passed)} passed, {len(run.failed)} failed, {len(run.known)} known issues")
        total_passed += len(run.passed)
        total_failed += len(run.failed)
    print(f"\n{'test':50} {'wall s':>8}")
    for run in runs:
        for test, seconds in sorted(run.test_times.items(), key=lambda item: -item[1]):
            print(f"{run.name + '::' + test:50} {seconds:8.1f}")
    print(f"\nall benches {time.monotonic() - started:.0f} s on {args.jobs} jobs")
    print(f"{total_passed} passed, {total_failed} failed")
    if total_passed == 0:
        return 1
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
