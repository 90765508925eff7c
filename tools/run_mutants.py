"""Run each mutant of the table against its catching test on a copy of rtl/.

usage: python tools/run_mutants.py [--table dv/mutants/table.tsv] --build DIR [--only M001]

The catching test column holds a suite name from dv/suites.txt, optionally
followed by a colon and one test name, or eqy and a proof script, or waived
and the reason. The product tree is never edited.
"""

import argparse
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(REPO / "dv" / "common"))
from run_suites import read_suites  # noqa: E402
from runner import BUILD_FAILED, WATCHDOG_TAG  # noqa: E402

RUNNER = REPO / "dv" / "common" / "runner.py"
MAX_WAIVED = 2


def read_table(path):
    lines = Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_test(suite_arguments, testcase, rtl, folder, timeout):
    """Return the verdict of one run: pass, fail, watchdog, timeout, build."""
    command = [sys.executable, str(RUNNER), *suite_arguments, "--build", str(folder / "sim")]
    if testcase:
        command += ["--testcase", testcase]
    environment = dict(os.environ, JV_RTL=str(rtl))
    with open(folder / "run.log", "w") as log:
        try:
            code = subprocess.run(command, cwd=REPO, env=environment, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    if code == BUILD_FAILED:
        return "build"
    results = folder / "sim" / "results.xml"
    if not results.is_file():
        return "crash"
    messages = []
    tests = 0
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        tests += 1
        for item in case.findall("failure") + case.findall("error"):
            messages.append(item.get("message", "") + (item.text or ""))
    if tests == 0:
        return "crash"
    if not messages:
        return "pass" if code == 0 else "crash"
    if any(WATCHDOG_TAG in text for text in messages):
        return "watchdog"
    # a simulator time limit is not the testbench's own cycle watchdog
    if all("SimTimeoutError" in text for text in messages):
        return "timeout"
    return "fail"


def apply(row, rtl):
    path = rtl / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    current = lines[index].split("//", 1)[0].strip() if index < len(lines) else None
    if current != row["old"]:
        # a line that moved is still the drawn line when its text is unique in the file
        matches = [number for number, text in enumerate(lines) if text.split("//", 1)[0].strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def prove(row, script, folder, timeout):
    """Equivalence of the mutated copy with the product by the row's eqy script."""
    shutil.copytree(REPO / "rtl", folder / "rtl")
    if not apply(row, folder / "rtl"):
        return "stale: line changed since the draw"
    text = (REPO / script).read_text().replace("@GOLD@", str(REPO / "rtl")).replace("@GATE@", str(folder / "rtl"))
    (folder / "mutant.eqy").write_text(text)
    with open(folder / "eqy.log", "w") as log:
        try:
            code = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=folder, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "equivalence undecided (time-out)"
    return "killed (proved equivalent)" if code == 0 else "equivalence not proved"


def main():
    parser = argparse.ArgumentParser(description="run the mutant table")
    parser.add_argument("--table", default=str(REPO / "dv" / "mutants" / "table.tsv"))
    parser.add_argument("--suites", default=str(REPO / "dv" / "suites.txt"))
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--only", action="append")
    args = parser.parse_args()

    if not Path(args.table).is_file():
        print(f"FAIL: mutant table {args.table} missing")
        return 1
    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("FAIL: no mutants in the table")
        return 1
    suites = dict(read_suites(args.suites))
    build = Path(args.build).resolve()
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)

    def split_test(row):
        suite, _, testcase = row.get("test", "").partition(":")
        return suite, testcase

    # each catching test must pass on the unmodified design first
    baselines = {split_test(row) for row in rows if split_test(row)[0] in suites}

    def baseline(key):
        folder = build / "baseline" / "_".join(filter(None, key))
        folder.mkdir(parents=True)
        return key, run_test(suites[key[0]], key[1], REPO / "rtl", folder, args.timeout)

    def mutant(row):
        suite, testcase = split_test(row)
        if not suite:
            return row, "no test assigned"
        if suite == "eqy":
            return row, prove(row, testcase, build / row["id"], args.timeout)
        if suite == "waived":
            shutil.copytree(REPO / "rtl", build / row["id"] / "rtl")
            if not apply(row, build / row["id"] / "rtl"):
                return row, "stale: line changed since the draw"
            return row, "waived" if testcase.strip() else "waived without a reason"
        if suite not in suites:
            return row, f"unknown suite {suite}"
        if baseline_verdict[(suite, testcase)] != "pass":
            return row, f"baseline {baseline_verdict[(suite, testcase)]}"
        folder = build / row["id"]
        shutil.copytree(REPO / "rtl", folder / "rtl")
        if not apply(row, folder / "rtl"):
            return row, "stale: line changed since the draw"
        verdict = run_test(suites[suite], testcase, folder / "rtl", folder, args.timeout)
        return row, {
            "fail": "killed",
            "watchdog": "killed (watchdog)",
            "pass": "survived",
            "build": "does not build",
            "timeout": "timed out",
            "crash": "simulation crashed",
        }[verdict]

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline_verdict = dict(pool.map(baseline, sorted(baselines)))
        outcomes = list(pool.map(mutant, rows))

    report = ["id\tfile\tline\tkind\ttest\tresult"]
    for row, result in outcomes:
        report.append("\t".join([row["id"], row["file"], row["line"], row["kind"], row.get("test", ""), result]))
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']:8} {row.get('test', '') or '-':30} {result}")
    (build / "report.tsv").write_text("\n".join(report) + "\n")

    killed = sum(result.startswith("killed") for _, result in outcomes)
    proved = sum(result == "killed (proved equivalent)" for _, result in outcomes)
    for kind in ("control", "datapath"):
        subset = [result for row, result in outcomes if row["kind"] == kind]
        kills = sum(result.startswith("killed") for result in subset)
        print(f"{kind}: {kills} of {len(subset)} killed")
    waived = sum(result == "waived" for _, result in outcomes)
    print(f"{killed} killed ({proved} of them proved equivalent), {waived} waived, "
          f"{len(outcomes) - killed - waived} not killed, of {len(outcomes)} mutants")
    if waived > MAX_WAIVED:
        print(f"FAIL: {waived} mutants waived, at most {MAX_WAIVED} allowed")
        return 1
    return 0 if killed + waived == len(outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
