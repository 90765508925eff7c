"""Summarize the synthesis timing log written by syn/timing.tcl.

usage: python tools/syn_report.py SYNTH_DIR [--log PATH]
"""

import argparse
import re
import sys
from pathlib import Path


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name:
            found[name].append(line)
    return found


def group_slack(lines, group):
    for line in lines:
        fields = line.split()
        if len(fields) == 2 and fields[0] == group:
            return float(fields[1])
    return None


def main():
    parser = argparse.ArgumentParser(description="print the synthesis summary")
    parser.add_argument("synth_dir")
    parser.add_argument("--log", help="timing log, found under SYNTH_DIR when omitted")
    args = parser.parse_args()

    logs = [Path(args.log)] if args.log else sorted(Path(args.synth_dir).glob("logs/*/*/*/1_3_timing.log"))
    if len(logs) != 1:
        print(f"FAIL: expected one timing log, found {len(logs)}")
        return 1
    found = sections(logs[0].read_text())
    errors = []

    counts = {}
    for key in ("cells", "macros"):
        match = [name for name in found if re.fullmatch(rf"{key} \d+", name)]
        if match:
            counts[key] = int(match[0].split()[1])
        else:
            errors.append(f"{key} count missing")
    corners = [name.split()[1] for name in found if name.startswith("setup ")]
    if not corners:
        errors.append("no setup section")
    if "end" not in found:
        errors.append("log ends early")

    print(f"cells  {counts.get('cells', '?')}")
    print(f"macros {counts.get('macros', '?')}")
    for corner in corners:
        setup = group_slack(found.get(f"setup {corner}", []), "clk")
        hold = group_slack(found.get(f"hold {corner}", []), "clk")
        paths = found.get(f"paths {corner}")
        if setup is None or hold is None or paths is None:
            errors.append(f"corner {corner} incomplete")
            continue
        print(f"corner {corner}: worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
        endpoints = [line for line in paths if re.search(r"\((MET|VIOLATED)\)\s*$", line)]
        for line in endpoints[:5]:
            print(f"  {line.strip()}")
        start = next((line for line in paths if line.startswith("Startpoint:")), None)
        end = next((line for line in paths if line.startswith("Endpoint:")), None)
        if not endpoints or not start or not end:
            errors.append(f"corner {corner} has no worst path")
            continue
        print(f"  worst path {start.split(':', 1)[1].strip()} -> {end.split(':', 1)[1].strip()}")

    for error in errors:
        print(f"FAIL: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
