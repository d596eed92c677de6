#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table."""

import argparse
import pathlib
import random
import re
import subprocess
import sys

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("!", ""),
    (" & ", " | "),
    (" | ", " & "),
    ("'0", "'1"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|count|ptr|pointer|pop|push|full|empty|"
                           r"credit|grant|busy|done|free|epoch)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|"
                  r"typedef|function|endfunction|assert|assume|cover|\)|\()")


def candidate_lines(files):
    """Yield (file, line number, text) of lines that an operator can change."""
    for path in files:
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "DTX_ASSERT" in text or "DTX_COVER" in text:
                in_assert = True
            if in_assert:
                if text.rstrip().endswith(")") or text.rstrip().endswith(";"):
                    in_assert = False
                continue
            if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
                continue
            code = text.split("//")[0]
            if pick_operator(code) is None:
                continue
            yield path, number, text


def test_for(path):
    """Name the unit testbench that owns a file."""
    name = path.name
    if path.parts[1] != "stage":
        return path.parts[1]
    for prefix, test in (("dtx_crc", "hash"), ("dtx_stage_hash", "hash"), ("dtx_exact", "exact"),
                         ("dtx_ternary", "ternary"), ("dtx_lpm", "lpm"),
                         ("dtx_stateful", "stateful")):
        if name.startswith(prefix):
            return test
    return "stage"


def pick_operator(code):
    for old, new in OPERATORS:
        if old == "!" and ("!=" in code or "!" not in code):
            continue
        if old == "<=" and re.match(r"^\s*\w[\w\[\]\.:+ ]*\s*<=", code) and code.count("<=") == 1:
            continue
        if old in code:
            return old, new
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    files = sorted(p for p in pathlib.Path("rtl").rglob("*.sv")
                   if "pkg" not in p.parts and "prim" not in p.parts and "top" not in p.parts)
    lines = list(candidate_lines(files))
    control = [entry for entry in lines if CONTROL_WORDS.search(entry[2])]
    data = [entry for entry in lines if not CONTROL_WORDS.search(entry[2])]
    print(f"draw: {len(control)} control and {len(data)} data lines in {len(files)} files")

    # Draw half from control logic with shuf, seeded for a repeatable draw
    def shuf(entries, count):
        text = "\n".join(f"{p}\t{n}" for p, n, _ in entries)
        seed_file = pathlib.Path("/tmp/dtx-mutant-seed")
        random.seed(args.seed)
        seed_file.write_bytes(random.randbytes(4096))
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                             input=text, capture_output=True, text=True, check=True).stdout
        chosen = set(tuple(line.split("\t")) for line in out.splitlines())
        return [e for e in entries if (str(e[0]), str(e[1])) in chosen]

    # Draw again only to add rows, never to replace the committed ones
    table = pathlib.Path(args.table)
    rows = []
    first = 1
    if table.exists():
        existing = [line.split("\t") for line in table.read_text().splitlines()
                    if line and not line.startswith("#")]
        taken = {(fields[1], fields[2]) for fields in existing}
        control = [e for e in control if (str(e[0]), str(e[1])) not in taken]
        data = [e for e in data if (str(e[0]), str(e[1])) not in taken]
        first = max(int(fields[0][1:]) for fields in existing) + 1
        rows = table.read_text().splitlines()
        print(f"draw: {table} holds {len(existing)} rows, adding {args.count} more")
    else:
        rows = ["# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL.",
                "# id\tfile\tline\tclass\told\tnew\ttest\tresolution"]

    drawn = shuf(control, args.count // 2) + shuf(data, args.count - args.count // 2)
    for index, (path, number, text) in enumerate(drawn, start=first):
        old_op, new_op = pick_operator(text.split("//")[0])
        new_text = text.replace(old_op, new_op, 1)
        unit = test_for(path)
        klass = "control" if CONTROL_WORDS.search(text) else "data"
        rows.append(f"M{index:02d}\t{path}\t{number}\t{klass}\t{text.strip()}\t{new_text.strip()}\t"
                    f"{unit}\topen")
    table.write_text("\n".join(rows) + "\n")
    print(f"draw: wrote {len(drawn)} rows to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
