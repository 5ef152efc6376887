#!/usr/bin/env python3
# ==============================================================================
# run.py : one cocotb test against a synthesized netlist
# ==============================================================================
"""Build a bench's toplevel from a netlist and its cell and macro models, and
run one test of the bench on it.

The bench is dv/<bench>/bench.py, of which only TOPLEVEL and TEST_MODULES are
used. Its RTL file lists, control files and bound checkers belong to the RTL
and are left out. The test must reach the toplevel's ports only, since the
netlist keeps no other names.
"""

import argparse
import importlib.util
import re
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import Icarus, Verilator

ROOT = Path(__file__).resolve().parents[2]
DV = ROOT / "dv"

# Verilator reads the cell models' specify blocks and the unused cells in
# their files, so these warnings say nothing about the netlist
VERILATOR_ARGS = [
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-SPECIFYIGN",
    "-Wno-MULTIDRIVEN",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O1",
]


class PortsVerilator(Verilator):
    """Verilator runner that opens only the toplevel's ports to cocotb.

    With every net of every cell public, the build of a small unit took five
    minutes, nearly all of it in the symbol table.
    """

    def __init__(self, jobs):
        super().__init__()
        self.jobs = jobs

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [argument for argument in commands[0] if argument != "--public-flat-rw"]
        make = commands[1]
        make[make.index("-j") + 1] = str(self.jobs)
        return commands


def ports_file(build_dir, toplevel):
    path = build_dir / "ports.vlt"
    path.write_text("`verilator_config\n"
                    f'public_flat_rw -module "{toplevel}" -var "i_*"\n'
                    f'public_flat_rw -module "{toplevel}" -var "o_*"\n')
    return path


def load_bench(name):
    spec = importlib.util.spec_from_file_location(f"bench_{name}", DV / name / "bench.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def module_of(bench, name, testcase):
    for module in bench.TEST_MODULES:
        source = (DV / name / f"{module}.py").read_text()
        if re.search(rf"^async def {testcase}\b", source, re.M):
            return module
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", nargs="+", required=True)
    parser.add_argument("--models", nargs="+", required=True,
                        help="cell and macro models of the netlist")
    parser.add_argument("--bench", default="top")
    parser.add_argument("--testcase", required=True)
    parser.add_argument("--simulator", default="icarus", choices=["icarus", "verilator"])
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs of a Verilator build")
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    # Missing inputs
    sources = [Path(path).resolve() for path in args.netlist + args.models]
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        print("netlist-test: missing " + ", ".join(missing))
        print("0 passed, 1 failed")
        return 1
    bench = load_bench(args.bench)
    module = module_of(bench, args.bench, args.testcase)
    if module is None:
        print(f"netlist-test: no test {args.testcase} in bench {args.bench}")
        print("0 passed, 1 failed")
        return 1

    # Build
    build_dir = Path(args.build).resolve() / f"{args.bench}_{args.simulator}"
    build_dir.mkdir(parents=True, exist_ok=True)
    sys.path[:0] = [str(DV), str(DV / args.bench)]
    if args.simulator == "verilator":
        runner = PortsVerilator(args.jobs)
        sources.insert(0, ports_file(build_dir, bench.TOPLEVEL))
    else:
        runner = Icarus()
    start = time.monotonic()
    try:
        runner.build(
            sources=sources,
            hdl_toplevel=bench.TOPLEVEL,
            build_args=VERILATOR_ARGS if args.simulator == "verilator" else [],
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=build_dir / "build.log",
        )
    except Exception as error:
        print(f"netlist-test: build failed: {error}, log {build_dir / 'build.log'}")
        print("0 passed, 1 failed")
        return 1
    build_seconds = time.monotonic() - start

    # Test
    test_dir = build_dir / args.testcase
    test_dir.mkdir(exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    start = time.monotonic()
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=bench.TOPLEVEL,
            testcase=args.testcase,
            seed=args.seed,
            build_dir=build_dir,
            test_dir=test_dir,
            results_xml=str(results),
            log_file=test_dir / "test.log",
        )
    except Exception as error:
        print(f"netlist-test: simulation ended early: {error}")
    test_seconds = time.monotonic() - start

    # A test that never reported counts as failed
    cases = []
    try:
        for case in ElementTree.parse(results).iter("testcase"):
            bad = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
            cases.append((case.get("name"), not bad))
    except (OSError, ElementTree.ParseError) as error:
        print(f"netlist-test: no results: {error}")
    passed = [name for name, good in cases if good and name == args.testcase]
    print(f"netlist-test: {args.bench}::{args.testcase} on {args.simulator}, "
          f"build {build_seconds:.0f} s, test {test_seconds:.0f} s, log {test_dir / 'test.log'}")
    print(f"{len(passed)} passed, {1 - len(passed)} failed")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
