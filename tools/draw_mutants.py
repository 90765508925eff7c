"""Draw mutants from RTL lines and append them to the mutant table.

usage: python tools/draw_mutants.py --count 20 --seed 1 rtl/jv_xfm.sv rtl/jv_sym.sv

Candidate lines are shuffled with shuf from a random stream made from the
seed, half of the draw is control logic and half datapath, and each line gets
the first fault of the fixed operator list that applies to it.
"""

import argparse
import hashlib
import re
import subprocess
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
COLUMNS = ["id", "file", "line", "old", "new", "kind", "test"]

SKIP = re.compile(
    r"^\s*($|`|end\b|begin\b|else\s*(begin)?\s*$|endcase|endmodule|endfunction|endgenerate|"
    r"module\b|import\b|input\b|output\b|inout\b|parameter\b|localparam\b|typedef\b|"
    r"logic\b|wire\b|reg\b|bit\b|int\b|genvar\b|function\b|always(_ff|_comb|_latch)?\b|"
    r"default\s*:\s*begin\s*$|\)|\(\s*$|package\b|endpackage\b|case\s*\(|unique\s+case\s*\(|"
    r"[a-z_]+\s*:\s*begin\s*$|.*\bbegin\s*:|if\s*\(!rst_n)"
)
CHECKER = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
CONDITIONAL = re.compile(r"`ifn?def\b")
ENDIF = re.compile(r"`endif\b")
MACRO_CALL = re.compile(r"^\s*`\w+\s*\(")
CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|_en\b|_en_|enable|\bstart|\bdone|busy|full|empty")

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("lt_to_le", r"(?<![<\-])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>\-=])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![>])>=", ">"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("add_to_sub", r"(?<![+\s'])\s*\+\s*(?![+:])", " - "),
    ("sub_to_add", r"(?<![-\s'])\s*-\s*(?![-:>])", " + "),
    ("bitand_to_bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor_to_bitand", r"(?<![|])\|(?![|=])", "&"),
    ("xor_to_xnor", r"\^(?!~)", "~^"),
    ("shl_to_shr", r"<<(?!<)", ">>"),
    ("shr_to_shl", r"(?<!>)>>(?!>)", "<<"),
    ("drop_not", r"~(?=[\w(])", ""),
    ("drop_bang", r"!(?=[\w(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("index_shift", r"\[(\d+)\]", None),
    ("constant_plus_one", r"(?<![\w'.])(\d+)(?![\w'.])", None),
]


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def invert_condition(code):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", code)
    if not match:
        return None
    return code[: match.start(1)] + "!(" + match.group(1) + ")" + code[match.end(1):]


def protect(text, blank=" "):
    """Blank out ranges and width casts, whose arithmetic is not logic."""
    masked = list(text)
    depth = 0
    for index, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth:
            masked[index] = blank
        if char == "]":
            depth = max(depth - 1, 0)
    for match in re.finditer(r"\([^()]*\)'", text):
        masked[match.start():match.end()] = blank * (match.end() - match.start())
    return "".join(masked)


def split_target(code):
    """Split off the assigned target or case label, which is not mutated."""
    for pattern in (r"^\s*assign\s+[^=]*=", r"^[^=]*?\w\s*<=", r"^\s*[\w']+\s*:(?!:)"):
        match = re.match(pattern, code)
        if match:
            return code[: match.end()], code[match.end():]
    return "", code


def mutate(code):
    """Return (operator, new code) for the first fault that applies, or None."""
    if re.search(r"\bif\s*\(", code):
        inverted = invert_condition(code)
        if inverted:
            return "invert_condition", inverted
    lhs, rhs = split_target(code)
    sep = ""
    masked = protect(rhs)
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, rhs if name == "index_shift" else masked)
        if not match:
            continue
        start, end = match.span()
        if name == "index_shift":
            value = int(match.group(1))
            new = f"[{value - 1 if value else 1}]"
        elif name == "constant_plus_one":
            new = str(int(match.group(1)) + 1)
        else:
            new = replacement

            # spaces matched around an operator must not swallow a blanked range or cast
            kept = protect(rhs, "\0")
            while start < end and kept[start] == "\0":
                start += 1
            while end > start and kept[end - 1] == "\0":
                end -= 1
        return name, lhs + sep + rhs[:start] + new + rhs[end:]
    return None


def candidates(files):
    found = {"control": [], "datapath": []}
    for name in files:
        path = Path(name)
        relative = path.resolve().relative_to(REPO).as_posix()
        in_block_comment = False
        checker_depth = 0
        macro_depth = 0
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            if "/*" in raw and "*/" not in raw:
                in_block_comment = True
            if in_block_comment:
                in_block_comment = "*/" not in raw
                continue
            code = strip_comment(raw)

            # simulation-only checkers and the lines of a macro call are not logic
            if checker_depth:
                checker_depth += len(CONDITIONAL.findall(code)) - len(ENDIF.findall(code))
                continue
            if CHECKER.match(code):
                checker_depth = 1
                continue
            if macro_depth or MACRO_CALL.match(code):
                macro_depth = max(macro_depth + code.count("(") - code.count(")"), 0)
                continue

            if SKIP.match(code) or not mutate(code):
                continue
            kind = "control" if CONTROL.search(code) else "datapath"
            found[kind].append(f"{relative}\t{number}")
    return found


def random_stream(seed, folder):
    path = Path(folder) / f"stream_{seed}.bin"
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuffled(lines, stream):
    if not lines:
        return []
    result = subprocess.run(["shuf", f"--random-source={stream}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description="append randomly drawn mutants to the table")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--table", default=str(REPO / "dv" / "mutants" / "table.tsv"))
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = Path(args.table)
    rows = table.read_text().splitlines() if table.is_file() else ["\t".join(COLUMNS)]
    taken = {tuple(row.split("\t")[1:3]) for row in rows[1:]}

    # a row that left the table keeps its id, so new ids follow the highest one
    next_id = max((int(row.split("\t")[0][1:]) for row in rows[1:]), default=0) + 1

    found = candidates(args.files)
    with tempfile.TemporaryDirectory() as folder:
        stream = random_stream(args.seed, folder)
        wanted = {"control": args.count // 2, "datapath": args.count - args.count // 2}
        drawn = []
        for kind in ("control", "datapath"):
            picks = [line for line in shuffled(found[kind], stream) if tuple(line.split("\t")) not in taken]
            if len(picks) < wanted[kind]:
                raise SystemExit(f"only {len(picks)} {kind} lines available, {wanted[kind]} wanted")
            drawn += [(kind, line) for line in picks[: wanted[kind]]]

    for kind, line in drawn:
        name, number = line.split("\t")
        code = strip_comment((REPO / name).read_text().splitlines()[int(number) - 1])
        _, new = mutate(code)
        rows.append("\t".join([f"M{next_id:03d}", name, number, code.strip(), new.strip(), kind, ""]))
        print(rows[-1])
        next_id += 1
    table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
