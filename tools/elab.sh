#!/usr/bin/env bash
# usage: tools/elab.sh TOP FILELIST OUTDIR [extra read_slang arguments]
set -euo pipefail

top=$1
file_list=$2
out=$3
shift 3
mkdir -p "$out"
command -v yosys >/dev/null || { echo "elab: yosys not found on PATH" >&2; exit 1; }
[ -f "$file_list" ] || { echo "elab: file list $file_list missing" >&2; exit 1; }

# latches are counted after proc, before any optimization can hide them
yosys -q -l "$out/elab.log" -p "
  read_slang -F $file_list --top $top $*
  hierarchy -check -top $top
  proc
  flatten
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr t:\$_DLATCH_* t:\$_SR_*
  select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr t:\$_DLATCH_* t:\$_SR_*
  check -assert
  memory_collect
  write_json $out/elab.json
"

# a variable that nothing assigns reaches the netlist as a constant x buffer
macro_build=0
case " $* " in *" -DJV_ASAP7 "*) macro_build=1 ;; esac

# in the macro build a writable array over 4,096 bits must have become a macro
python3 - "$out/elab.json" "$top" "$macro_build" <<'PY'
import json
import sys

netlist = json.load(open(sys.argv[1]))
module = netlist["modules"][sys.argv[2]]
names = {}
for name, net in module["netnames"].items():
    for bit in net["bits"]:
        names.setdefault(bit, name)
undriven = set()
for cell in module["cells"].values():
    if cell["type"] in ("$buf", "$pos") and all(bit == "x" for bit in cell["connections"]["A"]):
        for bit in cell["connections"]["Y"]:
            undriven.add(names.get(bit, str(bit)))
for name in sorted(undriven):
    print(f"elab: undriven {name}")
large = []
for name, cell in module["cells"].items():
    if cell["type"] == "$mem_v2":
        bits = int(cell["parameters"]["WIDTH"], 2) * int(cell["parameters"]["SIZE"], 2)
        writable = int(cell["parameters"]["WR_PORTS"], 2) > 0
        if sys.argv[3] == "1" and writable and bits > 4096:
            large.append(f"{name} ({bits} bits)")
for name in large:
    print(f"elab: array outside the RAM macros: {name}")
cells = len(module["cells"])
print(f"elab: {sys.argv[2]} flattened to {cells} cells, no latch, loop or driver problem"
      if not (undriven or large) else f"elab: {len(undriven)} undriven nets, {len(large)} large arrays")
sys.exit(1 if undriven or large or cells == 0 else 0)
PY
