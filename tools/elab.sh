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
  write_json $out/elab.json
"

# a variable that nothing assigns reaches the netlist as a constant x buffer
python3 - "$out/elab.json" "$top" <<'PY'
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
cells = len(module["cells"])
print(f"elab: {sys.argv[2]} flattened to {cells} cells, no latch, loop or driver problem"
      if not undriven else f"elab: {len(undriven)} undriven nets")
sys.exit(1 if undriven or cells == 0 else 0)
PY
