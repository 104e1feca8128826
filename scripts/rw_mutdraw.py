#!/usr/bin/env python3
# =============================================================================
# rw_mutdraw.py
# Draw mutant lines with shuf and pick their faults
# =============================================================================
"""Appends drawn rows to dv/mutants/mutants.tsv. Rows already there are kept."""

import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
NOTICE = ("# Deliberate test bugs. Each row is a one-line fault that make mutants "
          "applies to a copy of the RTL, never to the product.\n")
HEADER = NOTICE + "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"
# A row whose line is gone stays in the table behind this mark, so its id is
# never drawn again
LEFT = "# left: "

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
    with tempfile.NamedTemporaryFile() as rand:
        rand.write(source)
        rand.flush()
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={rand.name}"],
                             input="\n".join(lines), capture_output=True,
                             text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def mutate(text):
    for op, new in OPERATORS:
        match = re.search(op, text)
        if match:
            return text[:match.start()] + new + text[match.end():]
    return None


# A moved line is looked for this many lines either side of its old place
NEARBY = 200


def row_id(row):
    """Id of a live row, or of a row kept as a comment after it left."""
    text = row[len(LEFT):] if row.startswith(LEFT) else row
    head = text.split("\t")[0]
    return int(head[1:]) if re.fullmatch(r"M\d+", head) else None


def squeeze(text):
    return " ".join(text.split())


def respace(line, old, new):
    """Old and new rewritten with the spacing of line, which differs only there."""
    words = re.split(r"(\s+)", line.strip())
    old_words, new_words = old.split(), new.split()
    if len(old_words) != len(new_words):
        return None
    index = 0
    out = []
    for word in words:
        if word.isspace():
            out.append(word)
            continue
        out.append(new_words[index] if old_words[index] != new_words[index] else word)
        index += 1
    return line.strip(), "".join(out)


def relocate():
    """Follows moved lines and keeps a row whose line is gone as a comment."""
    lines = TABLE.read_text().splitlines(keepends=True)
    kept = []
    for row in lines:
        fields = row.rstrip("\n").split("\t")
        if row.startswith("#") or fields[0] == "id":
            kept.append(row)
            continue
        path = pathlib.Path(fields[3])
        text = path.read_text().splitlines() if path.exists() else []
        number = int(fields[4])
        if number <= len(text) and text[number - 1].strip() == fields[5]:
            kept.append(row)
            continue
        # Verible may realign a line, so spacing is ignored in the search
        found = [n for n, line in enumerate(text, 1)
                 if squeeze(line) == squeeze(fields[5]) and abs(n - number) <= NEARBY]
        spaced = respace(text[found[0] - 1], fields[5], fields[6]) if len(found) == 1 else None
        if spaced:
            fields[4] = str(found[0])
            fields[5], fields[6] = spaced
            kept.append("\t".join(fields) + "\n")
            print(f"{fields[0]} moved to line {found[0]}")
        else:
            kept.append(LEFT + row)
            print(f"{fields[0]} left the table, its line is gone")
    TABLE.write_text("".join(kept))


def main():
    parser = argparse.ArgumentParser(
        description="Follow moved rows, then draw new rows for the units given")
    parser.add_argument("--units", nargs="+")
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--data", type=int, default=0)
    parser.add_argument("--test")
    parser.add_argument("--seed", default="rockwood")
    args = parser.parse_args()

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    relocate()
    if not args.units:
        return 0
    if not args.test:
        parser.error("--test is required with --units")
    table = TABLE.read_text().splitlines()
    existing = [row for row in table if not row.startswith("#") and not row.startswith("id\t")]
    taken = {(row.split("\t")[3], row.split("\t")[4]) for row in existing}
    ids = [row_id(row) for row in table]
    next_id = max([i for i in ids if i is not None], default=0) + 1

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
