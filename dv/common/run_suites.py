"""Run every suite listed in a suites file through runner.py and summarize.

Each non-comment line of the suites file is a suite name followed by the
runner's arguments, with paths relative to the repository root.
"""

import argparse
import json
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from runner import REPO, check_results

RUNNER = Path(__file__).resolve().parent / "runner.py"


def read_suites(path):
    suites = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        name, *arguments = shlex.split(line)
        if any(name == other for other, _ in suites):
            raise SystemExit(f"{path}:{number}: suite {name} listed twice")
        suites.append((name, arguments))
    return suites


def run_suite(name, arguments, build, seed, timeout):
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, str(RUNNER), *arguments, "--build", str(folder)]
    if "--seed" not in arguments:
        command += ["--seed", str(seed)]
    start = time.monotonic()
    with open(folder / "run.log", "w") as log:
        try:
            code = subprocess.run(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return name, code, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="run the listed cocotb suites")
    parser.add_argument("--suites", default=str(REPO / "dv" / "suites.txt"))
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per suite")
    parser.add_argument("--only", action="append", help="run only these suites")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    suites = read_suites(args.suites)
    if args.only:
        suites = [suite for suite in suites if suite[0] in args.only]
    if not suites:
        print("FAIL: no suites to run")
        return 1

    passed = failed = skipped = suite_errors = 0
    broken = []
    metrics = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_suite, name, arguments, build, args.seed, args.timeout)
                for name, arguments in suites]
        for job in jobs:
            name, code, seconds = job.result()
            folder = build / name
            results = folder / "results.xml"
            if code == "timeout" or not results.is_file():
                reason = "timed out" if code == "timeout" else "no results.xml"
                broken.append(name)
                suite_errors += 1
                print(f"SUITE {name}: FAIL ({reason}, exit {code}), log {folder / 'run.log'}")
                continue
            tests, failures, skips, texts = check_results(results)
            passed += tests - failures - skips
            failed += failures
            skipped += skips
            state = "ok" if code == 0 and tests and not failures else "FAIL"
            if state == "FAIL":
                broken.append(name)
                suite_errors += int(not failures)
            print(f"SUITE {name}: {state}, {tests} tests, {failures} failed, "
                  f"{skips} skipped, exit {code}, {seconds:.0f} s")
            for text in texts:
                print(f"  FAILED {text}")
            metrics_file = folder / "metrics.jsonl"
            if metrics_file.is_file():
                for line in metrics_file.read_text().splitlines():
                    metrics.append((name, json.loads(line)))

    if metrics:
        print("\nmeasured targets")
        for name, row in metrics:
            target = ""
            if row.get("target") is not None:
                verdict = "met" if row.get("met") else "NOT MET"
                target = f"  target {row['compare']} {row['target']}  {verdict}"
            print(f"  {name:24} {row['name']:40} {row['value']} {row.get('unit', '')}{target}")

    if broken:
        print(f"\nfailing suites: {' '.join(broken)}")
    print(f"{passed} passed, {failed + suite_errors} failed, {skipped} skipped")
    return 1 if broken or failed else 0


if __name__ == "__main__":
    sys.exit(main())
