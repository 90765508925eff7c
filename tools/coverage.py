"""Line and branch coverage of rtl/ under the top-level suites.

usage: python tools/coverage.py --build DIR [--only top_regs] [--report-only]

A point counts once however many instances share it, and is covered when any
instance hit it. Annotated sources go to DIR/annotated.
"""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(REPO / "dv" / "common"))
from run_suites import read_suites, run_suite  # noqa: E402

SUITES = ["top_regs", "top_frames", "top_review", "top_rules", "top_corner", "top_cover",
          "top_link", "top_link_err", "top_recovery", "top_recovery_rules"]
# split the generated functions, because g++ takes over an hour on the one
# unsplit function that evaluates the logic behind the inputs
COVERAGE_ARGS = ["--build-arg=--coverage-line", "--build-arg=--coverage-user",
                 "--build-arg=--output-split-cfuncs", "--build-arg=1000"]
TARGET = 90.0
LARGEST = 15


def read_points(path):
    """Return {key text: (fields, count)} from a Verilator coverage file."""
    points = {}
    for raw in Path(path).read_text(encoding="latin-1").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", raw)
        if match:
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            points[match.group(1)] = (fields, int(match.group(2)))
    return points


def sim_only_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks, which synthesis never sees."""
    lines, depth, inside = set(), 0, 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        word = text.strip().split(" ")[0]
        if word in ("`ifdef", "`ifndef"):
            depth += 1
            if text.split() == ["`ifndef", "SYNTHESIS"] and not inside:
                inside = depth
        elif word == "`else" and inside == depth:
            inside = 0
        elif word == "`endif":
            if inside == depth:
                inside = 0
            depth -= 1
        if inside:
            lines.add(number)
    return lines


def early_returns(path):
    """First lines of functions that return anywhere but in their last statement.

    Verilator 5.052 puts the count of a block after its return statement, so a
    block that ends in return always reads zero although it runs. Functions in
    rtl/ assign their result and return it once at the end instead.
    """
    found, body = [], None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        word = text.split("//", 1)[0].strip()
        if re.match(r"function\b", word):
            body, first = [], number
        elif word.startswith("endfunction") and body is not None:
            statements = [item for item in body if not re.match(r"(end|endcase)\b", item)]
            if any(re.search(r"\breturn\b", item) for item in statements[:-1]):
                found.append(first)
            body = None
        elif body is not None and word:
            body.append(word)
    return found


def read_exclusions(path):
    """Rows of path pattern, line set per file, reason; every row needs a reason."""
    rows = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            raise SystemExit(f"{path}:{number}: need a path, a region and a reason")
        rows.append({"pattern": parts[0], "region": parts[1], "reason": parts[2],
                     "where": f"{path}:{number}", "used": 0, "live": 0})
    return rows


def excluded(row, file, fields, cache):
    if not fnmatch.fnmatch(file, row["pattern"]):
        return False
    line = int(fields["l"])
    if row["region"] == "sim-only":
        if file not in cache:
            cache[file] = sim_only_lines(REPO / file)
        return line in cache[file]
    lines, _, arm = row["region"].partition(":")
    first, _, last = lines.partition("-")
    return int(first) <= line <= int(last or first) and arm in ("", fields.get("o"))


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}%" if total else "    n/a"


def main():
    parser = argparse.ArgumentParser(description="coverage of rtl/ under the top suites")
    parser.add_argument("--build", required=True)
    parser.add_argument("--suites", default=str(REPO / "dv" / "suites.txt"))
    parser.add_argument("--only", action="append", help="suites to run (default: top suites)")
    parser.add_argument("--exclusions", default=str(REPO / "dv" / "coverage_exclusions.txt"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per suite")
    parser.add_argument("--report-only", action="store_true", help="reuse the coverage files")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    names = args.only or SUITES
    suites = dict(read_suites(args.suites))
    missing = [name for name in names if name not in suites]
    if missing:
        raise SystemExit(f"FAIL: coverage suites {missing} are not in {args.suites}, so the figure "
                         f"would leave out their tests; list them there before measuring")

    # a function that returns early would read zero in its returning blocks
    early = [f"{path.relative_to(REPO)}:{line}" for path in sorted((REPO / "rtl").glob("*.sv"))
             for line in early_returns(path)]
    if early:
        raise SystemExit(f"FAIL: functions that return before their last statement: {early}")

    # run the suites
    failed = []
    if not args.report_only:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            jobs = [pool.submit(run_suite, name, suites[name] + COVERAGE_ARGS, build,
                                args.seed, args.timeout) for name in names]
            for job in jobs:
                name, code, seconds = job.result()
                print(f"{name}: exit {code} after {seconds:.0f} s")
                if code != 0:
                    failed.append(name)
    data_files = [build / name / "coverage.dat" for name in names]
    for data in data_files:
        if not data.is_file():
            raise SystemExit(f"FAIL: coverage file missing: {data}")

    # merge, keep rtl/ only, drop exclusions
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                   check=True)
    rows = read_exclusions(args.exclusions)
    cache = {}
    kept = {}
    raw = defaultdict(lambda: defaultdict(int))
    for key, (fields, count) in read_points(merged).items():
        file = str(Path(fields["f"]).resolve().relative_to(REPO)) \
            if Path(fields["f"]).resolve().is_relative_to(REPO) else fields["f"]
        if not file.startswith("rtl/"):
            continue
        raw[fields["t"]][(file, fields["l"], fields.get("n", ""), fields.get("o", ""))] += count
        hits = [row for row in rows if excluded(row, file, fields, cache)]
        for row in hits:
            row["used"] += 1
            row["live"] += count > 0 and row["region"] != "sim-only"
        if not hits:
            kept[key] = (file, fields, count)
    stale = [row["where"] for row in rows if not row["used"]]
    if stale:
        raise SystemExit(f"FAIL: exclusions that match no coverage point: {stale}")

    # a line range names logic that never runs, so a hit means the reason is wrong or the line moved
    live = [row["where"] for row in rows if row["live"]]
    if live:
        raise SystemExit(f"FAIL: exclusions of lines that ran: {live}")
    filtered = build / "filtered.dat"
    filtered.write_text("# SystemC::Coverage-3\n" + "".join(
        f"C '{key}' {count}\n" for key, (_, _, count) in kept.items()), encoding="latin-1")
    annotated = build / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                    "--annotate-min", "1", str(filtered)], check=True,
                   stdout=subprocess.DEVNULL)

    # points by file, instances folded
    folded = defaultdict(int)
    for file, fields, count in kept.values():
        folded[(file, fields["t"], int(fields["l"]), fields.get("n", ""),
                fields.get("o", ""))] += count
    totals = defaultdict(lambda: [0, 0])
    missed = defaultdict(list)
    for (file, kind, line, _, comment), count in folded.items():
        for name in (file, "total"):
            totals[(name, kind)][0] += count > 0
            totals[(name, kind)][1] += 1
        if count == 0:
            missed[file].append((line, comment))

    print(f"\n{'file':32} {'lines':>18} {'branches':>18}  missed")
    for file in sorted({file for file, _ in totals if file.startswith("rtl/")}) + ["total"]:
        line_hit, line_all = totals[(file, "line")]
        branch_hit, branch_all = totals[(file, "branch")]
        note = f"  {len(missed[file])}" if missed.get(file) else ""
        print(f"{file:32} {percent(line_hit, line_all)} {line_hit:4}/{line_all:<4}"
              f" {percent(branch_hit, branch_all)} {branch_hit:4}/{branch_all:<4}{note}")
    raw_figures = {kind: (sum(count > 0 for count in raw[kind].values()), len(raw[kind]))
                   for kind in ("line", "branch")}
    print(f"{'total before exclusions':32} {percent(*raw_figures['line'])}"
          f" {raw_figures['line'][0]:4}/{raw_figures['line'][1]:<4}"
          f" {percent(*raw_figures['branch'])}"
          f" {raw_figures['branch'][0]:4}/{raw_figures['branch'][1]:<4}")
    user_hit, user_all = totals[("total", "user")]
    print(f"cover properties hit: {user_hit} of {user_all}")
    for file, fields, count in kept.values():
        if fields["t"] == "user" and count == 0:
            print(f"  not hit: {fields['o']} ({file}:{fields['l']})")

    print(f"\nmissed points by file as line:arm, annotated sources in {annotated}")
    for file in sorted(missed, key=lambda name: -len(missed[name]))[:LARGEST]:
        points = [f"{line}:{arm}" for line, arm in sorted(set(missed[file]))]
        print(f"  {file}: {len(missed[file])} at {', '.join(points[:12])}"
              f"{' ...' if len(points) > 12 else ''}")

    line_hit, line_all = totals[("total", "line")]
    branch_hit, branch_all = totals[("total", "branch")]
    met = line_all and branch_all and 100.0 * line_hit >= TARGET * line_all \
        and 100.0 * branch_hit >= TARGET * branch_all
    print(f"\ntarget {TARGET:.0f}% of lines and branches: {'met' if met else 'NOT MET'}")
    if failed:
        print(f"FAIL: suites failed, see their run.log: {failed}")
        return 1
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
