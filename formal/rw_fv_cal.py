#!/usr/bin/env python3
# =============================================================================
# rw_fv_cal.py
# Re-inserts known bugs on RTL copies and reruns proofs
# =============================================================================

import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUGS = ROOT / "formal" / "rw_fv_bugs.tsv"
KNOWN = ROOT / "formal" / "known_failures.txt"
DEPTH = 20
LIMIT = 1800


def load(only):
    rows = []
    for line in BUGS.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        bug, proof, task, path, old, new, fault = line.split("\t")
        if only and bug not in only and proof not in only:
            continue
        rows.append((bug, proof, task, path, old, new, fault))
    return rows


def run(build, row):
    bug, proof, task, path, old, new, fault = row
    work = build / bug
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "formal"):
        shutil.copytree(ROOT / folder, work / folder)

    # The bug must match exactly once, or the row is stale
    target = work / path
    text = target.read_text()
    if text.count(old) != 1:
        return f"{bug} {proof}/{task}: STALE, the faulty line matches {text.count(old)} times"
    target.write_text(text.replace(old, new))

    # An unbounded proof reruns as a bounded check of DEPTH within LIMIT
    # seconds, so the step of the first failure gives the depth that a
    # bounded proof would need. A bounded proof runs as it stands and must
    # fail within its own depth and time limit.
    script = work / "formal" / f"{proof}.sby"
    text = script.read_text()
    if "mode prove" in text:
        text = re.sub(r"^depth .*\n", "", text, flags=re.M)
        text = re.sub(r"^(\S+: *)?timeout .*\n", "", text, flags=re.M)
        text = text.replace("mode prove", f"mode bmc\ndepth {DEPTH}\ntimeout {LIMIT}")
        text = re.sub(r"(\[engines\]\n).*\n", r"\1smtbmc bitwuzla\n", text)
        script.write_text(text)

    log = work / "sby.log"
    with open(log, "w") as out:
        subprocess.run(["sby", "-f", "--prefix", str(work / proof), f"formal/{proof}.sby", task],
                       cwd=work, stdout=out, stderr=subprocess.STDOUT, check=False)
    text = log.read_text()
    found = re.search(r"failed assertion \S+?\.\\?(\S+) at \S+ step (\d+)", text) or \
        re.search(r"failed assertion \S+?\.\\?(\S+) at \S+", text)
    if "DONE (FAIL" in text and found:
        step = found.group(2) if found.lastindex == 2 else "induction"
        return f"{bug} {proof}/{task}: caught by {found.group(1)} at step {step} ({fault})"
    status = re.search(r"DONE \((\w+)", text)
    return f"{bug} {proof}/{task}: MISSED, proof returned {status.group(1) if status else 'nothing'} ({fault})"


def known():
    names = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#")[0].split()
            if line and line[0].startswith("cal/"):
                names.add(line[0][4:])
    return names


def main():
    build = Path(sys.argv[1]).resolve()
    only = set(sys.argv[2:])
    build.mkdir(parents=True, exist_ok=True)
    listed = known()
    missed = 0
    for row in load(only):
        line = run(build, row)
        if "caught" not in line and row[0] in listed:
            line += " (known)"
        elif "caught" not in line:
            missed += 1
        print(line, flush=True)
    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
