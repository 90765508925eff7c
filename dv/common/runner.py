"""Build one toplevel with Verilator and run cocotb test modules on it.

Example:
    python dv/common/runner.py --top jv_fifo --sources rtl/jv_fifo.sv \
        --test-dir dv/unit/common --module test_fifo --build /tmp/b/fifo

Exit status 0 only if results.xml exists, holds at least one test and no
test failed or errored; 3 if the model did not build.
"""

import argparse
import json
import os
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
COMMON = Path(__file__).resolve().parent

# one verilator model build at a time uses two jobs
BUILD_JOBS = 2
BUILD_FAILED = 3

# message tag of the testbench cycle watchdog, read by the mutant runner
WATCHDOG_TAG = "JV_WATCHDOG"

# these keep the model honest about unknown and initial values
VERILATOR_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]


def rtl_dir():
    return Path(os.environ.get("JV_RTL", REPO / "rtl")).resolve()


def remap(path):
    """Point a path under the repository's rtl/ at JV_RTL (mutant copies)."""
    path = Path(path)
    if not path.is_absolute():
        path = (Path.cwd() / path).resolve()
    try:
        relative = path.relative_to(REPO / "rtl")
    except ValueError:
        return path
    return rtl_dir() / relative


def read_file_list(file_list, sources, includes, defines):
    """Read a .f file whose paths are relative to its own folder (-F style)."""
    file_list = remap(file_list)
    base = file_list.parent
    for raw in file_list.read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        for token in line.split():
            if token.startswith("+incdir+"):
                for item in token[len("+incdir+"):].split("+"):
                    if item:
                        includes.append(remap(base / item))
            elif token.startswith("-I"):
                includes.append(remap(base / token[2:]))
            elif token.startswith("+define+"):
                for item in token[len("+define+"):].split("+"):
                    name, _, value = item.partition("=")
                    defines[name] = value if value else 1
            elif token.startswith(("-F", "-f")):
                raise SystemExit(f"nested file lists are not supported: {file_list}")
            else:
                sources.append(remap(base / token))


def check_results(results_xml):
    """Return (tests, failed, skipped, failure texts); raise if unusable."""
    if not results_xml.is_file():
        raise SystemExit(f"FAIL: results file missing: {results_xml}")
    root = ElementTree.parse(results_xml).getroot()
    tests = failed = skipped = 0
    failures = []
    for case in root.iter("testcase"):
        tests += 1
        name = case.get("name")
        if case.find("skipped") is not None:
            skipped += 1
        for tag in ("failure", "error"):
            for item in case.findall(tag):
                failed += 1
                failures.append(f"{name}: {item.get('message', '')}")
    return tests, failed, skipped, failures


def print_metrics(metrics_file):
    if not metrics_file.is_file():
        return []
    rows = [json.loads(line) for line in metrics_file.read_text().splitlines() if line]
    for row in rows:
        target = ""
        if row.get("target") is not None:
            verdict = "met" if row.get("met") else "NOT MET"
            target = f" (target {row['compare']} {row['target']}, {verdict})"
        print(f"METRIC {row['name']} = {row['value']} {row.get('unit', '')}{target}")
    return rows


def parse_args(argv):
    parser = argparse.ArgumentParser(description="build and run one cocotb suite")
    parser.add_argument("--top", required=True, help="HDL toplevel module")
    parser.add_argument("--sources", nargs="*", default=[], help="HDL source files")
    parser.add_argument("-f", "--file-list", action="append", default=[],
                        help=".f file, paths relative to its own folder")
    parser.add_argument("--test-dir", required=True, help="folder holding the test modules")
    parser.add_argument("--module", action="append", required=True,
                        help="cocotb test module (repeatable)")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("--seed", type=int, default=1, help="cocotb and verilator seed")
    parser.add_argument("--testcase", action="append", default=None,
                        help="run only this test (repeatable)")
    parser.add_argument("-D", "--define", action="append", default=[], help="NAME or NAME=VALUE")
    parser.add_argument("-G", "--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--plusarg", action="append", default=[], help="+name or +name=value")
    parser.add_argument("--build-arg", action="append", default=[],
                        help="extra verilator argument, e.g. --build-arg=--coverage-user")
    parser.add_argument("--include", action="append", default=[], help="include folder")
    parser.add_argument("--env", action="append", default=[], help="NAME=VALUE for the test")
    parser.add_argument("--require", action="append", default=[],
                        help="file the tests need, e.g. expected results; missing is a failure")
    parser.add_argument("--waves", action="store_true", help="dump dump.vcd in the build folder")
    return parser.parse_args(argv)


def main(argv=None):
    args = parse_args(argv)
    # verilator takes seed zero as a request for a random seed
    if args.seed < 1:
        raise SystemExit("FAIL: --seed must be a positive integer")

    import cocotb_tools.runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

    sources, includes, defines = [], [rtl_dir()], {}
    for file_list in args.file_list:
        read_file_list(file_list, sources, includes, defines)
    sources += [remap(source) for source in args.sources]
    includes += [remap(folder) for folder in args.include]
    for item in args.define:
        name, _, value = item.partition("=")
        defines[name] = value if value else 1
    parameters = dict(item.split("=", 1) for item in args.param)
    if not sources:
        raise SystemExit("FAIL: no sources given")
    for required in args.require:
        if not Path(required).is_file():
            raise SystemExit(f"FAIL: required file missing: {required}")
    for source in sources:
        if not source.is_file():
            raise SystemExit(f"FAIL: source missing: {source}")

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    test_dir = Path(args.test_dir).resolve()
    for path in (str(COMMON), str(test_dir)):
        if path not in sys.path:
            sys.path.insert(0, path)

    results_xml = build / "results.xml"
    metrics_file = build / "metrics.jsonl"
    for stale in (results_xml, metrics_file):
        stale.unlink(missing_ok=True)

    # cocotb hands this interpreter's sys.path to the build as PYTHONPATH, and
    # Verilator's makefile runs python3 from PATH: put this interpreter first so
    # a different python3 never reads another version's standard library
    interpreter_bin = str(Path(sys.executable).parent)
    os.environ["PATH"] = os.pathsep.join([interpreter_bin, os.environ.get("PATH", "")])

    runner = cocotb_runner.get_runner("verilator")
    # a model that does not build exits with its own status for the mutant runner
    try:
        runner.build(
            sources=[str(source) for source in sources],
            includes=[str(folder) for folder in includes],
            defines=defines,
            parameters=parameters,
            build_args=VERILATOR_ARGS + args.build_arg,
            hdl_toplevel=args.top,
            build_dir=build,
            waves=args.waves,
            always=True,
        )
    except (RuntimeError, subprocess.CalledProcessError) as error:
        print(f"BUILD FAILED: {error}")
        return BUILD_FAILED

    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"] + args.plusarg
    extra_env = dict(item.split("=", 1) for item in args.env)
    extra_env["JV_METRICS"] = str(metrics_file)
    extra_env["JV_SEED"] = str(args.seed)
    # a failing or crashing simulation is judged from results.xml below
    try:
        runner.test(
            test_module=args.module,
            hdl_toplevel=args.top,
            hdl_toplevel_lang="verilog",
            testcase=args.testcase,
            seed=args.seed,
            plusargs=plusargs,
            extra_env=extra_env,
            build_dir=build,
            test_dir=build,
            results_xml=str(results_xml),
            waves=args.waves,
        )
    except RuntimeError as error:
        print(f"simulation ended with an error: {error}")

    tests, failed, skipped, failures = check_results(results_xml)
    print_metrics(metrics_file)
    for failure in failures:
        print(f"FAILED {failure}")
    print(f"{args.top}: {tests} tests, {failed} failed, {skipped} skipped")
    if tests == 0:
        print("FAIL: no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
