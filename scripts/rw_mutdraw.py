#!/usr/bin/env python3
# =============================================================================
# rw_mutdraw.py
# Draw mutant lines with shuf and pick their faults
# =============================================================================
"""Appends drawn rows to dv/mutants/mutants.tsv; rows already there are kept."""

import argparse
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
NOTICE = ("# Deliberate test bugs. Each row is a one-line fault that make mutants "
          "applies to a copy of the RTL, never to the product.\n")
HEADER = NOTICE + "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"

# Fixed operator list, tried in order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"\+ 1", "- 1"),
    (r"- 1", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|case|vld|valid|state|rdy|pop|push|alloc|free|"
                     r"hold|stall|crd|credit|gnt|en|busy|lock|wake)\w*\b")
# Declarations, loop headers and reset branches are not drawn
SKIP = re.compile(r"^\s*(//|assert|assume|cover|`|import|module|endmodule|"
                  r"input|output|localparam|parameter|typedef|for\b|\)|\(|$)")


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted(pathlib.Path("rtl", unit).glob("*.sv")):
            in_props = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if re.search(r"Assertions", text):
                    in_props = True
                if in_props or SKIP.match(text) or "i_rst_n" in text:
                    continue
                if any(re.search(op, text) for op, _ in OPERATORS):
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append(f"{unit}\t{kind}\t{path}\t{number}")
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    rand = pathlib.Path("/tmp/rw_mutdraw.seed")
    rand.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={rand}"],
                         input="\n".join(lines), capture_output=True,
                         text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def mutate(text):
    for op, new in OPERATORS:
        match = re.search(op, text)
        if match:
            return text[:match.start()] + new + text[match.end():]
    return None


def relocate():
    """Follows moved lines; drops a row whose line is gone."""
    lines = TABLE.read_text().splitlines(keepends=True)
    kept = []
    for row in lines:
        fields = row.rstrip("\n").split("\t")
        if row.startswith("#") or fields[0] == "id":
            kept.append(row)
            continue
        text = pathlib.Path(fields[3]).read_text().splitlines()
        number = int(fields[4])
        if number <= len(text) and text[number - 1].strip() == fields[5]:
            kept.append(row)
            continue
        found = [n for n, line in enumerate(text, 1) if line.strip() == fields[5]]
        if len(found) == 1:
            fields[4] = str(found[0])
            kept.append("\t".join(fields) + "\n")
            print(f"{fields[0]} moved to line {found[0]}")
        else:
            print(f"{fields[0]} dropped, its line is gone")
    TABLE.write_text("".join(kept))


def main():
    if sys.argv[1:] == ["--relocate"]:
        return relocate()
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", default="rockwood")
    args = parser.parse_args()

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    existing = [row for row in TABLE.read_text().splitlines()[1:]
                if not row.startswith("#")][1:]
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing}
    next_id = max([int(row.split("\t")[0][1:]) for row in existing], default=0) + 1

    pool = [row for row in candidates(args.units)
            if tuple(row.split("\t")[2:4]) not in taken]
    rows = []
    for kind, count in (("control", args.control), ("data", args.data)):
        drawn = shuf([r for r in pool if r.split("\t")[1] == kind], count,
                     args.seed + kind)
        for row in drawn:
            unit, _, path, number = row.split("\t")
            old = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            new = mutate(old)
            rows.append(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t"
                        f"{old.strip()}\t{new.strip()}\t{args.test}\n")
            next_id += 1
    with TABLE.open("a") as table:
        table.writelines(rows)
    print(f"{len(rows)} rows added to {TABLE}")


if __name__ == "__main__":
    sys.exit(main())
