"""Check or write the stamp that lets make pnr keep a layout whose inputs are unchanged.

usage: python tools/pnr_stamp.py --flow FLOW_HOME --config CONFIG --check-script TCL
         [--power-script TCL] {check,write} LAYOUT_DIR SYNTH_DIR
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
from pathlib import Path

STAMP = "pnr.stamp"
# exit status of check for a layout that runs again, kept apart from the errors 1 and 2
RUN = 3

# config variables read by synthesis alone, which the netlist stands for, and the config's own
# names, which reach the flow only through the flow variables they set
NOT_AFTER_SYNTHESIS = re.compile(r"JV_.*|MAKEFILE_LIST|VERILOG_.*|SYNTH_.*|ADDER_MAP_FILE|SDC_FILE")
SOURCE_ATTRIBUTE = re.compile(r'[ \t]*\(\* src = "(?:[^"\\]|\\.)*" \*\)[ \t]*\n?')


def digest(data):
    return hashlib.sha256(data).hexdigest()


def one_file(folder, pattern):
    files = sorted(folder.glob(pattern))
    if len(files) != 1:
        raise SystemExit(f"FAIL: expected one {pattern} in {folder}, found {len(files)}")
    return files[0]


def netlist(folder, name):
    text = one_file(folder, f"results/*/{name}/*/1_2_yosys.v").read_text()
    return SOURCE_ATTRIBUTE.sub("", text)


def make_env():
    # the outer make's command line must not override the config while its names are read
    return {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def config_names(config, name):
    command = ["make", "-pn", "-f", str(config), f"JV_LAYOUT={name}", "--eval=stamp-none:", "stamp-none"]
    listing = subprocess.run(command, env=make_env(), capture_output=True, text=True, check=True).stdout
    origin = f"# makefile (from '{config}', line "
    lines = listing.splitlines()
    names = set()
    for previous, line in zip(lines, lines[1:]):
        match = re.match(r"([A-Za-z_][A-Za-z0-9_]*) :?= ", line + " ")
        if previous.startswith(origin) and match:
            names.add(match.group(1))
    return sorted(names)


def flow_values(flow, config, name, work_home, names):
    command = ["make", "-s", "--no-print-directory", "-f", f"{flow}/Makefile", f"DESIGN_CONFIG={config}"]
    command += [f"WORK_HOME={work_home}", f"JV_LAYOUT={name}"] + [f"print-{var}" for var in names]
    printed = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    values = {}
    for line in printed.splitlines():
        var, _, value = line.partition(": ")
        if var in names:
            values[var] = " ".join(value.split())
    missing = [var for var in names if var not in values]
    if missing:
        raise SystemExit(f"FAIL: the flow printed no value for {' '.join(missing)}")
    return values


def source_commit(repo):
    commit = subprocess.run(["git", "-C", repo, "rev-parse", "--short=7", "HEAD"],
                            capture_output=True, text=True, check=True).stdout.strip()
    changes = subprocess.run(["git", "-C", repo, "status", "--porcelain", "--untracked-files=no"],
                             capture_output=True, text=True, check=True).stdout
    return commit + ("-dirty" if changes.strip() else "")


def inputs(args, synth_dir, name):
    names = [var for var in config_names(args.config, name) if not NOT_AFTER_SYNTHESIS.fullmatch(var)]
    values = flow_values(args.flow, args.config, name, synth_dir, names + ["JV_REPO", "SDC_FILE", "OPENROAD_EXE"])
    repo = values["JV_REPO"]

    lines = [f"netlist {digest(netlist(synth_dir, name).encode())}"]
    version = subprocess.run([values["OPENROAD_EXE"], "-version"], capture_output=True, text=True, check=True)
    lines.append(f"openroad {version.stdout.strip()}")

    # paths in the source tree are named from its root, and every file named is read whole
    files = [values["SDC_FILE"], str(Path(args.check_script).resolve())]
    if args.power_script:
        files.append(str(Path(args.power_script).resolve()))
    for var in names:
        value = values[var].replace(repo + "/", "$(JV_REPO)/")
        lines.append(f"variable {var} {value}")
        files += [word for word in values[var].split() if word.startswith("/")]
    for path in dict.fromkeys(files):
        if not os.path.isfile(path):
            raise SystemExit(f"FAIL: {path} is not a file")
        lines.append(f"file {path.replace(repo + '/', '$(JV_REPO)/')} {digest(Path(path).read_bytes())}")
    return repo, lines


def input_name(line):
    fields = line.split()
    return fields[0] if fields[0] in ("netlist", "openroad") else " ".join(fields[:2])


def read_stamp(layout_dir):
    path = layout_dir / STAMP
    if not path.is_file():
        return None
    header = {}
    lines = path.read_text().splitlines()
    for line in lines[:3]:
        key, _, value = line.partition(" ")
        header[key] = value
    return header, lines[3:]


def finished(layout_dir, power):
    name = layout_dir.name
    final = sorted(layout_dir.glob(f"results/*/{name}/*/6_final.odb"))
    for stem in ("6_3_check", "6_4_power") if power else ("6_3_check",):
        logs = sorted(layout_dir.glob(f"logs/*/{name}/*/{stem}.log"))
        if len(logs) != 1 or "\n== end" not in logs[0].read_text(errors="replace"):
            return False
    return len(final) == 1


def write_stamp(layout_dir, commit, outcome, lines):
    text = f"commit {commit}\nlayout {outcome}\nsha256 {digest(chr(10).join(lines).encode())}\n"
    (layout_dir / STAMP).write_text(text + "\n".join(lines) + "\n")


def check(args, layout_dir, synth_dir):
    name = layout_dir.name
    stamp = read_stamp(layout_dir)
    if not layout_dir.is_dir():
        print(f"{name}: layout runs, none was made")
        return RUN
    if not finished(layout_dir, args.power_script):
        print(f"{name}: layout runs, the one in {layout_dir} did not finish")
        return RUN
    if stamp is None:
        print(f"{name}: layout runs, the finished one has no stamp")
        return RUN

    header, stamped = stamp
    _, lines = inputs(args, synth_dir, name)
    if header.get("sha256") != digest("\n".join(lines).encode()) or stamped != lines:
        changed = ", ".join(dict.fromkeys(input_name(line) for line in sorted(set(lines) ^ set(stamped))))
        print(f"{name}: layout runs, the one from {header.get('commit')} differs in {changed}")
        return RUN

    write_stamp(layout_dir, header["commit"], "kept", lines)
    print(f"{name}: layout kept from {header['commit']}, its netlist and flow inputs are unchanged")
    return 0


def write(args, layout_dir, synth_dir):
    name = layout_dir.name
    if not finished(layout_dir, args.power_script):
        raise SystemExit(f"FAIL: {layout_dir} holds no finished layout of {name}")

    # a layout made earlier is stamped only from a tree that synthesizes to its own netlist
    if synth_dir != layout_dir:
        if netlist(synth_dir, name) != netlist(layout_dir, name):
            raise SystemExit(f"FAIL: {name} synthesizes to another netlist than the one of {layout_dir}")
        sdc = one_file(layout_dir, f"results/*/{name}/*/1_2_yosys.sdc").read_bytes()
        if sdc != one_file(synth_dir, f"results/*/{name}/*/1_2_yosys.sdc").read_bytes():
            raise SystemExit(f"FAIL: the SDC differs from the one {layout_dir} was laid out with")

    repo, lines = inputs(args, synth_dir, name)
    commit = source_commit(repo)
    write_stamp(layout_dir, commit, "run", lines)
    print(f"{name}: stamp written for the layout of {commit}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="check or write the stamp of one layout")
    parser.add_argument("--flow", required=True, help="FLOW_HOME of the OpenROAD flow")
    parser.add_argument("--config", required=True, type=Path, help="syn/config.mk of the source tree")
    parser.add_argument("--check-script", required=True, help="syn/pnr_check.tcl of the source tree")
    parser.add_argument("--power-script", help="syn/pnr_power.tcl of the source tree, for a layout with blocks")
    parser.add_argument("command", choices=("check", "write"))
    parser.add_argument("layout_dir", type=Path, help="layout folder, named by its layout")
    parser.add_argument("synth_dir", type=Path, help="folder of the flow's synthesis of the same layout")
    args = parser.parse_args()
    args.config = args.config.resolve()

    layout_dir = args.layout_dir.resolve()
    synth_dir = args.synth_dir.resolve()
    if args.command == "check":
        return check(args, layout_dir, synth_dir)
    return write(args, layout_dir, synth_dir)


if __name__ == "__main__":
    sys.exit(main())
