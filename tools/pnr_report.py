"""Summarize the routed layouts written by make pnr, one work folder per module.

usage: python tools/pnr_report.py [--with-blocks LAYOUT ...] MODULE_DIR [MODULE_DIR ...]

Each folder is named by its layout (a unit, a part of one, a unit with its parts as macros
or the block with its units as macros, syn/config.mk) and must hold that layout's logs; a
missing folder, log or figure fails the module. A layout named by --with-blocks must also
hold the power check of its macros. The stamp written by make pnr tells whether the layout
was run or kept and from which commit it was made.
"""

import argparse
import json
import re
import sys
from pathlib import Path

from syn_report import sections

CORNERS = ("WC", "BC")
SUPPLIES = ("VDD", "VSS")


def worst_slack(lines):
    slacks = []
    for line in lines:
        fields = line.split()
        if len(fields) == 2 and re.fullmatch(r"-?\d+(\.\d+)?", fields[1]):
            slacks.append(float(fields[1]))
    return min(slacks) if slacks else None


def one_file(folder, pattern, errors, what):
    files = sorted(folder.glob(pattern))
    if len(files) != 1:
        errors.append(f"expected one {what}, found {len(files)}")
        return None
    return files[0]


def elapsed_seconds(text):
    total = 0.0
    for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec", text):
        hours, minutes, seconds = match.groups()
        total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def power_summary(folder, row, errors):
    log = one_file(folder, f"logs/*/{folder.name}/*/6_4_power.log", errors, "power check log")
    found = sections(log.read_text(errors="replace")) if log else {}
    unpowered = set()
    row["unpowered"] = None
    for net in SUPPLIES:
        if f"power {net}" not in found:
            errors.append(f"power check of {net} missing")
            return
        landed = {}
        for line in found[f"power {net}"]:
            fields = line.split()
            if len(fields) == 3 and fields[2].isdigit():
                landed[fields[0]] = int(fields[2])
        if not landed or len(landed) != row.get("macros"):
            errors.append(f"power check of {net} lists {len(landed)} macros of {show(row.get('macros'), 'd')}")
        missed = sorted(inst for inst, vias in landed.items() if not vias)
        if missed:
            listed = ", ".join(missed[:3]) + (", ..." if len(missed) > 3 else "")
            errors.append(f"{len(missed)} macros off the {net} grid ({listed})")
        unpowered.update(missed)

        grid = [name for name in found if re.fullmatch(rf"grid {net} [01]", name)]
        if not grid:
            errors.append(f"grid check of {net} missing")
        elif grid[0].endswith("0"):
            errors.append(f"{net} grid has unconnected shapes or instances (check_power_grid)")
    if "end" not in found:
        errors.append("power check log ends early")
    row["unpowered"] = len(unpowered)


def unit_summary(folder, with_blocks):
    errors = []
    row = {"unit": folder.name}
    if not folder.is_dir():
        row["minutes"] = 0.0
        row["memory"] = None
        return row, ["no layout folder, the module is not laid out"]

    # the logs of the layout that the folder is named after, not of another design
    check = one_file(folder, f"logs/*/{folder.name}/*/6_3_check.log", errors, "check log")
    found = sections(check.read_text(errors="replace")) if check else {}
    for key in ("cells", "macros", "routed", "unrouted"):
        match = [name for name in found if re.fullmatch(rf"{key} \d+", name)]
        if match:
            row[key] = int(match[0].split()[1])
        else:
            errors.append(f"{key} section missing")
    if row.get("routed") == 0 or row.get("unrouted"):
        errors.append(f"nets left unrouted ({show(row.get('unrouted'), 'd')})")
    if check and "end" not in found:
        errors.append("check log ends early")
    if with_blocks:
        power_summary(folder, row, errors)

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = worst_slack(found.get(f"{kind} {corner}", []))
            row[f"{kind} {corner}"] = slack
            if slack is None:
                errors.append(f"{kind} slack at {corner} missing")
            elif slack < 0:
                errors.append(f"negative {kind} slack at {corner}")

    # the stock metric, and the violation list of the router when it wrote one
    metrics = one_file(folder, f"logs/*/{folder.name}/*/5_2_route.json", errors, "route metrics file")
    if metrics:
        try:
            value = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
        except (json.JSONDecodeError, AttributeError):
            value = None
        if value is None:
            errors.append("router DRC count missing")
        else:
            row["drc"] = int(value)
            if row["drc"]:
                errors.append(f"{row['drc']} router DRC violations")
    listing = sorted(folder.glob(f"reports/*/{folder.name}/*/5_route_drc.rpt"))
    if listing and "drc" in row:
        listed = len(re.findall(r"^\s*violation type:", listing[0].read_text(), re.M))
        if listed != row["drc"]:
            errors.append(f"router DRC count {row['drc']} disagrees with {listed} listed")

    # the first two lines of the stamp (tools/pnr_stamp.py)
    stamp = folder / "pnr.stamp"
    lines = stamp.read_text().splitlines()[:2] if stamp.is_file() else []
    header = dict(line.partition(" ")[::2] for line in lines)
    row["layout"] = header.get("layout", "unstamped")
    row["commit"] = header.get("commit")

    texts = [log.read_text(errors="replace") for log in sorted(folder.glob(f"logs/*/{folder.name}/*/*.log"))]
    row["minutes"] = sum(elapsed_seconds(text) for text in texts) / 60
    memory = [int(value) for text in texts for value in re.findall(r"Peak memory: (\d+)KB", text)]
    row["memory"] = max(memory) / 2**20 if memory else None
    return row, errors


def show(value, form):
    return "?" if value is None else format(value, form)


def main():
    parser = argparse.ArgumentParser(description="print the layout summary of each module")
    parser.add_argument("--with-blocks", action="append", default=[], metavar="LAYOUT",
                        help="a layout with blocks, whose power check is required")
    parser.add_argument("unit_dirs", nargs="+", type=Path)
    args = parser.parse_args()

    heads = ["module", "cells", "macros", "unpowered", "unrouted", "drc"]
    heads += [f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")]
    heads += ["minutes", "peak GB", "layout", "commit"]
    print("  ".join(f"{head:>10}" for head in heads))

    failures = []
    for folder in args.unit_dirs:
        with_blocks = folder.name in args.with_blocks
        row, errors = unit_summary(folder, with_blocks)
        cells = [row["unit"], show(row.get("cells"), "d"), show(row.get("macros"), "d")]
        cells += [show(row.get("unpowered"), "d") if with_blocks else "-"]
        cells += [show(row.get("unrouted"), "d"), show(row.get("drc"), "d")]
        for corner in CORNERS:
            cells += [show(row.get(f"{kind} {corner}"), ".1f") for kind in ("setup", "hold")]
        cells += [show(row["minutes"], ".0f"), show(row["memory"], ".1f")]
        cells += [row.get("layout", "none"), show(row.get("commit"), "s")]
        print("  ".join(f"{cell:>10}" for cell in cells))
        failures += [f"{row['unit']}: {error}" for error in errors]

    for failure in failures:
        print(f"FAIL: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
