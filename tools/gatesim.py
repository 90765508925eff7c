"""Run the gate-level tests on the synthesized jv_venc netlist in Icarus Verilog.

usage: python tools/gatesim.py --netlist 1_2_yosys.v --cells PLATFORM/verilog/stdcell --build DIR
"""

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
COMMON = REPO / "dv" / "common"
TOP_DIR = REPO / "dv" / "top"
sys.path.insert(0, str(COMMON))

from runner import check_results  # noqa: E402

CELL_GLOB = "asap7sc7p5t_*.v"
# older releases leave the delayed nets of the cells' timing checks undriven, so every flop stays at X
ICARUS_MAJOR = 13
MODULE = "test_venc_gate"
TESTS = 3


def fail(text):
    print(f"FAIL: {text}")
    return 1


def defined_modules(paths):
    names = set()
    for path in paths:
        names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(errors="replace"), re.MULTILINE))
    return names


def main():
    parser = argparse.ArgumentParser(description="gate-level tests of the synthesized netlist")
    parser.add_argument("--netlist", required=True, help="Verilog netlist written by make synth")
    parser.add_argument("--cells", required=True, help="folder of the ASAP7 standard-cell Verilog models")
    parser.add_argument("--build", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--testcase", action="append", default=None, help="run only this test (repeatable)")
    args = parser.parse_args()

    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            return fail(f"{tool} not found")
        banner = subprocess.run([tool, "-V"], stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True).stdout
        match = re.search(r"version (\d+)", banner)
        if not match or int(match.group(1)) < ICARUS_MAJOR:
            return fail(f"{shutil.which(tool)} is not Icarus Verilog {ICARUS_MAJOR} or later")
    netlist = Path(args.netlist).resolve()
    if not netlist.is_file():
        return fail(f"netlist missing: {netlist} (run make synth first)")
    cells = sorted(Path(args.cells).glob(CELL_GLOB))
    if not cells:
        return fail(f"no cell models {CELL_GLOB} in {args.cells}")
    macros = sorted((REPO / "syn" / "models").glob("*.v"))

    # every flop and memory must start at X, so no model may give them a value
    for model in cells + macros:
        if re.search(r"^\s*initial\b|\$readmem", model.read_text(errors="replace"), re.MULTILINE):
            return fail(f"{model} gives its state an initial value")

    text = netlist.read_text()
    used = set(re.findall(r"^\s+(\w+)\s+\\?\S+\s*\($", text, re.MULTILINE))
    missing = sorted(used - defined_modules(cells + macros) - {"jv_venc"})
    if missing:
        return fail(f"no model for {' '.join(missing)}")
    print(f"netlist {netlist}: {len(used)} cell types, {len(cells)} cell model files, {len(macros)} macro models")

    import cocotb_tools.runner as cocotb_runner

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    results_xml = build / "results.xml"
    results_xml.unlink(missing_ok=True)
    for path in (str(COMMON), str(TOP_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)

    sources = [REPO / "rtl" / "jv_pkg.sv", TOP_DIR / "jv_venc_tb.sv", netlist] + macros + cells
    runner = cocotb_runner.get_runner("icarus")
    start = time.monotonic()
    try:
        runner.build(
            sources=[str(source) for source in sources],
            hdl_toplevel="jv_venc_tb",
            build_dir=build,
            timescale=("1ns", "1ps"),
            always=True,
        )
    except (RuntimeError, SystemExit) as error:
        return fail(f"Icarus build: {error}")
    built = time.monotonic()
    try:
        runner.test(
            test_module=MODULE,
            hdl_toplevel="jv_venc_tb",
            hdl_toplevel_lang="verilog",
            testcase=args.testcase,
            seed=args.seed,
            extra_env={"JV_METRICS": str(build / "metrics.jsonl"), "JV_SEED": str(args.seed)},
            build_dir=build,
            test_dir=build,
            results_xml=str(results_xml),
        )
    except RuntimeError as error:
        print(f"simulation ended with an error: {error}")
    done = time.monotonic()

    if not results_xml.is_file():
        return fail("no results.xml")
    tests, failed, skipped, failures = check_results(results_xml)
    for failure in failures:
        print(f"FAILED {failure}")
    print(f"gate-level: {tests} tests, {failed} failed, {skipped} skipped, "
          f"build {built - start:.0f} s, simulation {done - built:.0f} s")
    expected = len(args.testcase) if args.testcase else TESTS
    if tests < expected:
        return fail(f"{tests} tests ran, expected {expected}")
    return 1 if failed or skipped else 0


if __name__ == "__main__":
    sys.exit(main())
