#!/usr/bin/env python3
# =============================================================================
# rw_tblcheck.py
# Table image freshness, row rules and model coverage check
# =============================================================================

import argparse
import os
import subprocess
import sys


# Filter operation that records each state source of a link CompData
GRANT_SF = {"MST_EVT": "SF_SET_EV", "MST_TRK": "SF_SET_TRK", "MST_I": "SF_SET_I",
            "MST_PSN": "SF_SET_I", "MST_S": "SF_SET_S", "MST_O": "SF_SET_O",
            "MST_E": "SF_SET_E", "MST_M": "SF_SET_E"}


def grant_rows(pkg, table):
    """Source lines of rows whose link CompData and filter write disagree."""
    oq = pkg.enums["rw_oq_e"]
    op = pkg.enums["rw_op_e"]
    mst = {val: sym for sym, val in pkg.enums["rw_mst_e"].items()}
    sfop = pkg.enums["rw_sfop_e"]
    wrong = []
    rows = list(table.rows.values()) + list(table.defaults.values())
    for where, ent in sorted(rows, key=lambda row: row[0]):
        for msg in (ent["msg0"], ent["msg1"]):
            if msg["dst"] == oq["OQ_LNK_DAT"] and msg["op"] == op["OP_COMP_DATA"]:
                if ent["sf_op"] != sfop[GRANT_SF[mst[msg["st"]]]]:
                    wrong.append(where)
    return wrong


def saved_grant_rows(pkg, table):
    """Source lines of rows that grant the saved state without freeing the data slot.

    A saved ErrRsp of the local home is state I, and the engine sends a link
    CompData of that state as a poisoned ErrRsp, which reads no slot. The row
    must free the data slot with SLOT_FREE, which a grant that reads the slot
    turns into a free after the read. A row under t_hold has its slot action
    for the holder's victim slot, so its grant must free the holder's data
    slot with its read (LNK_DAT variant 0). Every row that saves the home's
    ErrRsp therefore frees the data slot itself.
    """
    codes = pkg.enums["rw_ecode_e"]
    oq = pkg.enums["rw_oq_e"]
    op = pkg.enums["rw_op_e"]
    mst_trk = pkg.enums["rw_mst_e"]["MST_TRK"]
    slot_free = pkg.enums["rw_slotop_e"]["SLOT_FREE"]
    ecode_w = pkg.params["ECODE_W"]
    wrong = []
    for where, ent in sorted(table.sourced_image(), key=lambda row: row[0] or ""):
        if ent is None:
            continue
        grants = [msg for msg in (ent["msg0"], ent["msg1"])
                  if msg["dst"] == oq["OQ_LNK_DAT"] and msg["op"] == op["OP_COMP_DATA"]
                  and msg["st"] == mst_trk]
        if ent["t_hold"]:
            if any(msg["var_"] != 0 for msg in grants):
                wrong.append(where)
        elif grants and ent["slot_op"] != slot_free:
            wrong.append(where)
    for index, (where, ent) in enumerate(table.sourced_image()):
        if ent is None or (index & ((1 << ecode_w) - 1)) != codes["EV_A_F_ERR"]:
            continue
        if ent["save"] and not ent["t_free"] and ent["slot_op"] != slot_free:
            wrong.append(where)
    return sorted(set(wrong))


def lost_victim_rows(pkg, table):
    """Source lines of peer-lost rows that drop a victim whose answer never came.

    A state waits for a back-invalidation answer when it keeps its tracker on
    the answer (snoop-to-peer entries free theirs). Its peer-lost row serves
    a victim shown exclusive or owned. The row must leave the way pending,
    keep the tracker, leave that state, give back the victim slot and raise
    the resend of a state that writes the victim back, so that the victim's
    WrData is poisoned. The peer-lost event of a victim shown shared is keyed
    as the clean answer (EV_A_L_SNPRSP), so that row must finish the victim
    or write the line over its way, and must move to a state that waits for
    no answer and whose own peer-lost row does nothing, since the tracker
    takes no second peer-lost event.
    """
    codes = pkg.enums["rw_ecode_e"]
    oq = pkg.enums["rw_oq_e"]
    op = pkg.enums["rw_op_e"]
    sfop = pkg.enums["rw_sfop_e"]
    slot_vfree = pkg.enums["rw_slotop_e"]["SLOT_VFREE"]
    slot_none = pkg.enums["rw_slotop_e"]["SLOT_NONE"]
    ecode_w = pkg.params["ECODE_W"]
    image = table.sourced_image()
    names = {num: name for name, num in table.states["agent"].items()}

    def row(state, code):
        return image[(state << ecode_w) | code]

    answers = (codes["EV_A_L_SNPRSP"], codes["EV_A_L_SNPRSPDATA"])
    waiting = set()
    for state in table.states["agent"].values():
        for code in answers:
            ent = row(state, code)[1]
            if ent is not None and not ent["t_free"]:
                waiting.add(state)

    def writes_victim_back(state):
        ent = row(state, codes["EV_A_RESEND"])[1]
        if ent is None:
            return False
        return any(msg["dst"] == oq["OQ_FAB_REQ"] and msg["op"] == op["OP_WRITE_BACK"]
                   and msg["var_"] == 1 for msg in (ent["msg0"], ent["msg1"]))

    # A victim WriteBack waits for the read's own answer, whose rows raise
    # the resend that sends it
    def writes_back_after_read(state):
        for code in (codes["EV_A_F_COMPDATA"], codes["EV_A_F_ERR"]):
            ent = row(state, code)[1]
            if ent is None or not ent["resend"] or not writes_victim_back(ent["nxt"]):
                return False
        return True

    def needs_no_loss(state):
        if state == 0:
            return True
        ent = row(state, codes["EV_A_PEERLOST"])[1]
        if ent is None:
            return False
        return (ent["nxt"] == state and ent["msg0"]["dst"] == oq["OQ_NONE"]
                and ent["msg1"]["dst"] == oq["OQ_NONE"] and ent["sf_op"] == sfop["SF_NONE"]
                and ent["slot_op"] == slot_none and not ent["resend"] and not ent["t_free"])

    wrong = []
    for state in sorted(waiting):
        where, ent = row(state, codes["EV_A_L_SNPRSP"])
        name = "%s EV_A_L_SNPRSP" % names[state]
        if ent is None:
            wrong.append("%s has no row for a lost victim shown shared" % name)
        else:
            why = []
            if ent["sf_op"] == sfop["SF_NONE"] or ent["sf_op"] == sfop["SF_ALLOC"]:
                why.append("leaves the victim pending")
            if ent["t_free"]:
                why.append("frees the way's owner")
            if ent["nxt"] in waiting:
                why.append("waits for the link")
            elif not needs_no_loss(ent["nxt"]):
                why.append("moves to a state that needs a peer-lost event of its own")
            if why:
                wrong.append("%s (%s) %s" % (name, where, ", ".join(why)))
        where, ent = row(state, codes["EV_A_PEERLOST"])
        name = "%s EV_A_PEERLOST" % names[state]
        if ent is None:
            wrong.append("%s has no row" % name)
            continue
        why = []
        if ent["sf_op"] == sfop["SF_VICDONE"]:
            why.append("finishes the victim as clean")
        elif ent["sf_op"] != sfop["SF_NONE"]:
            why.append("writes over the pending way")
        if ent["t_free"]:
            why.append("frees the way's owner")
        if ent["nxt"] in waiting:
            why.append("waits for the link")
        elif not (ent["slot_op"] == slot_vfree and
                  ((ent["resend"] and writes_victim_back(ent["nxt"])) or
                   (not ent["resend"] and writes_back_after_read(ent["nxt"])))):
            why.append("leaves the victim without a poisoned WriteBack")
        if why:
            wrong.append("%s (%s) %s" % (name, where, ", ".join(why)))
    return wrong


def held_victim_rows(pkg, table):
    """Source lines of rows that answer from a holder's victim slot without freeing it.

    A row under t_hold that sends data from the holder's victim slot (FAB_DAT
    variant 3) hands the victim data to the snooping home. It must give the
    slot back with SLOT_VFREE, which frees it after the message has read it,
    and no row under t_hold may free a victim slot that none of its messages
    reads. The holder's later rows cannot free the slot safely, because the
    answer can still wait in the fabric data queue.
    """
    oq = pkg.enums["rw_oq_e"]
    slot_vfree = pkg.enums["rw_slotop_e"]["SLOT_VFREE"]
    wrong = []
    rows = list(table.rows.values()) + list(table.defaults.values())
    for where, ent in sorted(rows, key=lambda row: row[0]):
        if not ent["t_hold"]:
            continue
        reads = any(msg["dst"] == oq["OQ_FAB_DAT"] and msg["var_"] == 3
                    for msg in (ent["msg0"], ent["msg1"]))
        frees = ent["slot_op"] == slot_vfree
        if reads and not frees:
            wrong.append("%s keeps the holder's victim slot" % where)
        elif frees and not reads:
            wrong.append("%s frees a victim slot that it does not read" % where)
def victim_err_rows(pkg, table, side_of):
    """Victim states that wait for the local home without a row for its ErrRsp.

    A victim state is one that a row taking a victim moves to, or that such a
    state reaches by a row that neither finishes the victim nor writes over
    its way. It waits for the local home when it has a row for CompData, Comp
    or WrGo. The fabric answers a request once, so an ErrRsp that no row
    takes leaves the tracker, its line lock and its pending way in place. The
    row must not free the way's owner, and in a state that still waits for
    the back-invalidation answer it must neither finish the victim nor write
    over its way.
    """
    codes = pkg.enums["rw_ecode_e"]
    sfop = pkg.enums["rw_sfop_e"]
    ecode_w = pkg.params["ECODE_W"]
    image = table.sourced_image()
    names = {num: name for name, num in table.states["agent"].items()}
    agent = [code for code in range(1 << ecode_w) if side_of(code) == "agent"]
    ends = [num for name, num in sfop.items() if name.startswith("SF_SET_")] + \
        [sfop["SF_VICDONE"]]

    def row(state, code):
        return image[(state << ecode_w) | code]

    # Victim states, from the rows that take a victim
    todo = []
    for _, ent in image:
        if ent is not None and ent["nxt_vic"] != ent["nxt"]:
            todo.append(ent["nxt_vic"])
    victim = set()
    while todo:
        state = todo.pop()
        if state in victim or state == 0:
            continue
        victim.add(state)
        for code in agent:
            ent = row(state, code)[1]
            if ent is not None and ent["sf_op"] not in ends:
                todo.append(ent["nxt"])

    # States that still wait for the back-invalidation answer
    answers = (codes["EV_A_L_SNPRSP"], codes["EV_A_L_SNPRSPDATA"])
    binv = set(state for state in victim for code in answers
               if row(state, code)[1] is not None and not row(state, code)[1]["t_free"])

    home = (codes["EV_A_F_COMPDATA"], codes["EV_A_F_COMP"], codes["EV_A_F_WRGO"])
    wrong = []
    for state in sorted(victim):
        if all(row(state, code)[1] is None for code in home):
            continue
        where, ent = row(state, codes["EV_A_F_ERR"])
        name = "%s EV_A_F_ERR" % names[state]
        if ent is None:
            wrong.append("%s has no row" % name)
            continue
        why = []
        if ent["t_free"] and not ent["t_hold"] and ent["sf_op"] not in ends:
            why.append("frees the way's owner")
        if state in binv and ent["sf_op"] != sfop["SF_NONE"]:
            why.append("finishes the victim before its answer")
        if state in binv and ent["t_free"]:
            why.append("frees the tracker before the victim's answer")
        if why:
            wrong.append("%s (%s) %s" % (name, where, ", ".join(why)))
    return wrong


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

    # A data grant to the peer writes the filter with the state it carries
    wrong = grant_rows(pkg, table)
    if wrong:
        print("test-table: FAIL, %d rows grant CompData on the link without recording its "
              "state in the filter: %s" % (len(wrong), "; ".join(wrong)))
        return 1

    # A grant of the saved state frees the data slot, read or not
    wrong = saved_grant_rows(pkg, table)
    if wrong:
        print("test-table: FAIL, %d rows grant the saved state without freeing the data slot: %s"
              % (len(wrong), "; ".join(wrong)))
        return 1

    # A victim lost with the link stays recorded until the home has it
    # poisoned, unless it was shown shared and is finished as clean
    lost = lost_victim_rows(pkg, table)
    if lost:
        print("test-table: FAIL, %d peer-lost rows drop a victim whose answer never came: %s"
              % (len(lost), "; ".join(lost)))
        return 1

    # A snoop that takes the victim data frees the victim slot after its read
    held = held_victim_rows(pkg, table)
    if held:
        print("test-table: FAIL, %d rows answer a snoop from the holder's victim slot "
              "without freeing it after the read: %s" % (len(held), "; ".join(held)))
        return 1

    # A victim state takes the local home's ErrRsp
    unanswered = victim_err_rows(pkg, table, rw_tblasm.side_of)
    if unanswered:
        print("test-table: FAIL, %d victim states leave a local home ErrRsp untaken: %s"
              % (len(unanswered), "; ".join(unanswered)))
        return 1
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
