#!/usr/bin/env python3
# =============================================================================
# rw_tblcheck.py
# Table image freshness and protocol model coverage check
# =============================================================================

import argparse
import os
import subprocess
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pkg", default="rtl/pkg/rw_pkg.sv")
    parser.add_argument("--src", default="table/rw_table.src")
    parser.add_argument("--hex", default="table/rw_table.hex")
    parser.add_argument("--murphi", default="model/rw_table.m")
    parser.add_argument("--pairs", default="model/reached_pairs.txt")
    parser.add_argument("--build", default="build/table")
    args = parser.parse_args()

    here = os.path.dirname(os.path.abspath(__file__))
    sys.path.insert(0, here)
    import rw_tblasm

    # Assemble into the build folder
    os.makedirs(args.build, exist_ok=True)
    fresh = os.path.join(args.build, "rw_table.hex")
    fresh_model = os.path.join(args.build, "rw_table.m")
    run = subprocess.run(
        [sys.executable, os.path.join(here, "rw_tblasm.py"), "--pkg", args.pkg,
         "--src", args.src, "--out", fresh, "--murphi", fresh_model],
        capture_output=True, text=True)
    if run.returncode != 0:
        print("test-table: FAIL, assembler: %s" % run.stderr.strip())
        return 1

    # Committed image up to date
    try:
        committed = open(args.hex).read()
    except OSError as exc:
        print("test-table: FAIL, %s" % exc)
        return 1
    if committed != open(fresh).read():
        print("test-table: FAIL, %s differs from the assembled source" % args.hex)
        return 1
    try:
        committed_model = open(args.murphi).read()
    except OSError as exc:
        print("test-table: FAIL, %s" % exc)
        return 1
    if committed_model != open(fresh_model).read():
        print("test-table: FAIL, %s differs from the assembled source" % args.murphi)
        return 1

    # Every pair the model reached has a valid row
    pkg = rw_tblasm.Pkg(args.pkg)
    table = rw_tblasm.Table(pkg, args.src)
    words = [int(line, 16) for line in committed.splitlines()[1:]]
    ecode_w = pkg.params["ECODE_W"]
    try:
        pairs = [line.split() for line in open(args.pairs)
                 if line.strip() and not line.startswith("#")]
    except OSError as exc:
        print("test-table: FAIL, %s" % exc)
        return 1
    if not pairs:
        print("test-table: FAIL, %s lists no pairs" % args.pairs)
        return 1
    missing = []
    for pair in pairs:
        try:
            code = table.code(args.pairs, pair[1])
            side = rw_tblasm.side_of(code)
            if pair[0] == "*":
                states = list(table.states[side].values())
            else:
                states = [table.state(args.pairs, side, pair[0])]
        except (rw_tblasm.AsmError, IndexError) as exc:
            missing.append("%s (%s)" % (" ".join(pair), exc))
            continue
        if not all(words[(state << ecode_w) | code] >> 63 for state in states):
            missing.append(" ".join(pair))
    valid = sum(1 for word in words if word >> 63)
    if missing:
        print("test-table: FAIL, %d of %d reached pairs have no valid row: %s"
              % (len(missing), len(pairs), "; ".join(missing)))
        return 1
    print("test-table: PASS, image current, %d valid rows, all %d reached pairs covered"
          % (valid, len(pairs)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
