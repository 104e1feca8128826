#!/usr/bin/env python3
# =============================================================================
# rw_tblasm.py
# Transition table assembler, source to hex image
# =============================================================================

import argparse
import re
import sys

# -----------------------------------------------------------------------------
# Package reader
# -----------------------------------------------------------------------------


class Pkg:
    """Enums, vector typedefs and packed structs of rw_pkg.sv."""

    def __init__(self, path):
        text = re.sub(r"//[^\n]*", "", open(path).read())
        self.params = {}
        for name, expr in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
            try:
                self.params[name] = self.eval(expr)
            except (NameError, SyntaxError, TypeError):
                pass
        self.enums = {}
        self.widths = {"logic": 1}
        for rng, body, name in re.findall(
            r"typedef\s+enum\s+logic\s*\[([^\]]+)\]\s*\{([^}]*)\}\s*(\w+)\s*;", text
        ):
            self.widths[name] = self.range_width(rng)
            values = {}
            for sym, val in re.findall(r"(\w+)\s*=\s*\d*'d(\d+)", body):
                values[sym] = int(val)
            self.enums[name] = values
        for rng, name in re.findall(r"typedef\s+logic\s*\[([^\]]+)\]\s*(\w+)\s*;", text):
            try:
                self.widths[name] = self.range_width(rng)
            except (NameError, SyntaxError, TypeError):
                pass
        self.structs = {}
        for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            fields = []
            for decl in body.split(";"):
                decl = decl.strip()
                if not decl:
                    continue
                m = re.match(r"(\w+)\s*(\[[^\]]+\])?\s*(\w+)$", decl)
                if not m:
                    fields = None
                    break
                typ, rng, fname = m.groups()
                if rng:
                    width = self.range_width(rng[1:-1])
                elif typ in self.widths:
                    width = self.widths[typ]
                else:
                    fields = None
                    break
                fields.append((fname, typ, width))
            if fields is not None:
                self.structs[name] = fields
                self.widths[name] = sum(f[2] for f in fields)

    def eval(self, expr):
        return int(eval(expr, {"__builtins__": {}}, dict(self.params)))

    def range_width(self, rng):
        hi, lo = rng.split(":")
        return self.eval(hi) - self.eval(lo) + 1

    def enum(self, name, sym, prefix, where):
        table = self.enums[name]
        key = sym if sym.startswith(prefix) else prefix + sym
        if key not in table:
            raise AsmError(where, "unknown symbol '%s' for %s" % (sym, name))
        return table[key]


class AsmError(Exception):
    def __init__(self, where, msg):
        super().__init__("%s: %s" % (where, msg))


# -----------------------------------------------------------------------------
# Load rule
# -----------------------------------------------------------------------------

RULE_FUNC = (r"function\s+automatic\s+logic\s+(\w+)\s*\(\s*(\w+)\s+(\w+)\s*\)\s*;"
             r"\s*(\w+)\s*=\s*([^;]+);\s*endfunction")
RULE_TOKEN = r"&&|\|\||==|!=|<=|>=|[<>!()]|\d+'[bdh][0-9a-fA-F_]+|[A-Za-z_][\w.]*|\S"
RULE_OPS = {"&&": " and ", "||": " or ", "!": " not ", "(": "(", ")": ")",
            "==": "==", "!=": "!=", "<=": "<=", ">=": ">=", "<": "<", ">": ">"}
RULE_CMP = ("==", "!=", "<=", ">=", "<", ">")
RULE_BASE = {"b": 2, "d": 10, "h": 16}


class LoadRule:
    """The load rule of the engine package, row_refused and the functions it
    calls, applied to a row."""

    def __init__(self, pkg, path):
        text = re.sub(r"/\*.*?\*/", "", open(path).read(), flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        self.pkg = pkg
        self.path = path
        self.consts = {}
        for values in pkg.enums.values():
            self.consts.update(values)
        self.funcs = {}
        for name, typ, arg, lhs, expr in re.findall(RULE_FUNC, text):
            if lhs == name and typ in pkg.structs:
                self.funcs[name] = (typ, arg, expr)
        if self.funcs.get("row_refused", ("",))[0] != "rw_tent_t":
            raise AsmError(path, "no row_refused function of the form the assembler reads")
        self.text = " ".join(self.funcs["row_refused"][2].split())
        self.code = {}
        self.compile_func("row_refused", [])

    def compile_func(self, name, stack):
        if name in stack:
            raise AsmError(self.path, "load rule function %s calls itself" % name)
        typ, arg, expr = self.funcs[name]
        toks = re.findall(RULE_TOKEN, expr)
        py = []
        pos = 0
        while pos < len(toks):
            tok = toks[pos]
            nxt = toks[pos + 1] if pos + 1 < len(toks) else ""
            if tok == "!" and nxt != "(":
                after = toks[pos + 2] if pos + 2 < len(toks) else ""
                if after in RULE_CMP:
                    raise AsmError(self.path, "%s negates an operand of a comparison without "
                                   "parentheses" % name)
            if tok in RULE_OPS:
                py.append(RULE_OPS[tok])
            elif tok.startswith(arg + "."):
                fields = tok.split(".")[1:]
                self.check_path(typ, fields, name, False)
                py.append("v(a, %s)" % ", ".join(repr(f) for f in fields))
            elif re.match(r"\d+'[bdh]", tok):
                width, val = tok.split("'")
                py.append(str(int(val[1:].replace("_", ""), RULE_BASE[val[0]])))
            elif tok in self.consts:
                py.append(str(self.consts[tok]))
            elif tok in self.funcs and nxt == "(" and pos + 3 < len(toks) and toks[pos + 3] == ")":
                callee = toks[pos + 2]
                ctyp = self.funcs[tok][0]
                if not callee.startswith(arg + "."):
                    raise AsmError(self.path, "%s calls %s on '%s', not a field" % (name, tok, callee))
                fields = callee.split(".")[1:]
                if self.check_path(typ, fields, name, True) != ctyp:
                    raise AsmError(self.path, "%s calls %s on '%s', not a %s" % (name, tok, callee, ctyp))
                self.compile_func(tok, stack + [name])
                py.append("f[%r](v(a, %s))" % (tok, ", ".join(repr(f) for f in fields)))
                pos += 4
                continue
            else:
                raise AsmError(self.path, "%s uses '%s', which the assembler cannot read" % (name, tok))
            pos += 1
        self.code[name] = compile("".join(py).strip(), self.path, "eval")

    def check_path(self, struct, fields, func, whole):
        for pos, name in enumerate(fields):
            members = {f[0]: f[1] for f in self.pkg.structs.get(struct, [])}
            if name not in members:
                raise AsmError(self.path, "%s reads '%s', not a field of %s" % (func, name, struct))
            struct = members[name]
        if (struct in self.pkg.structs) != whole:
            raise AsmError(self.path, "%s reads the whole field '%s'" % (func, fields[-1]))
        return struct

    def call(self, name, val):
        def field(base, *fields):
            for name in fields:
                base = base.get(name, 0) if isinstance(base, dict) else 0
            return base
        funcs = {fname: (lambda sub, fname=fname: self.call(fname, sub)) for fname in self.code}
        return bool(eval(self.code[name], {"__builtins__": {}}, {"v": field, "a": val, "f": funcs}))

    def refused(self, ent):
        return self.call("row_refused", ent)


# -----------------------------------------------------------------------------
# Source reader
# -----------------------------------------------------------------------------

COLUMNS = ["state", "event", "nxt", "nxt_vic", "msg0", "msg1", "sf", "pin",
           "trk", "slot", "frel", "flags", "err"]
TRK_FLAGS = {"alloc": "t_alloc", "free": "t_free", "wait": "t_wait",
             "park": "t_park", "hold": "t_hold"}
ROW_FLAGS = {"resend": "resend", "wake": "wake", "save": "save"}
FST_SUFFIX = {"I": 0, "S": 1, "O": 2, "E": 3}
HOME_CODES = 24


def side_of(code):
    return "home" if code < HOME_CODES else "agent"


class Table:
    def __init__(self, pkg, path):
        self.pkg = pkg
        self.states = {"home": {}, "agent": {}}
        self.errors = {"-": 0}
        self.rows = {}
        self.defaults = {}
        self.lines = []
        for num, line in enumerate(open(path), 1):
            text = line.split("#", 1)[0].split()
            if text:
                self.lines.append(("%s:%d" % (path, num), text))
        for where, tok in self.lines:
            if tok[0] == "state":
                self.add_state(where, tok)
            elif tok[0] == "error":
                self.add_error(where, tok)
        for where, tok in self.lines:
            if tok[0] not in ("state", "error"):
                self.add_row(where, tok)

    def add_state(self, where, tok):
        if len(tok) != 4 or tok[1] not in self.states:
            raise AsmError(where, "expected 'state <home|agent> <name> <number>'")
        side, name, num = tok[1], tok[2], int(tok[3], 0)
        width = self.pkg.params["STATE_W"]
        if not 0 <= num < (1 << width):
            raise AsmError(where, "state number %d does not fit" % num)
        table = self.states[side]
        if name in table or num in table.values():
            raise AsmError(where, "duplicate state '%s'" % name)
        table[name] = num

    def add_error(self, where, tok):
        if len(tok) != 3:
            raise AsmError(where, "expected 'error <name> <number>'")
        num = int(tok[2], 0)
        if tok[1] in self.errors or not 0 < num < 16:
            raise AsmError(where, "bad or duplicate error code '%s'" % tok[1])
        self.errors[tok[1]] = num

    def code(self, where, text):
        base, _, fst = text.partition("+")
        code = self.pkg.enum("rw_ecode_e", base, "EV_", where)
        if fst:
            if fst not in FST_SUFFIX:
                raise AsmError(where, "unknown filter state '%s'" % fst)
            code += FST_SUFFIX[fst]
        return code

    def state(self, where, side, name):
        if name not in self.states[side]:
            raise AsmError(where, "unknown %s state '%s'" % (side, name))
        return self.states[side][name]

    def msg(self, where, text):
        if text == "-":
            return {"dst": 0, "op": 0, "st": 0, "var_": 0}
        parts = text.split(":")
        if len(parts) != 4:
            raise AsmError(where, "message '%s' is not queue:opcode:state:variant" % text)
        var = int(parts[3])
        if not 0 <= var < 4:
            raise AsmError(where, "variant %d does not fit" % var)
        return {
            "dst": self.pkg.enum("rw_oq_e", parts[0], "OQ_", where),
            "op": self.pkg.enum("rw_op_e", parts[1], "OP_", where),
            "st": self.pkg.enum("rw_mst_e", parts[2], "MST_", where),
            "var_": var,
        }

    def add_row(self, where, tok):
        if len(tok) != len(COLUMNS):
            raise AsmError(where, "expected %d columns, found %d" % (len(COLUMNS), len(tok)))
        col = dict(zip(COLUMNS, tok))
        code = self.code(where, col["event"])
        side = side_of(code)
        if col["state"] == "*":
            own = None
        else:
            own = self.state(where, side, col["state"])

        def next_state(name):
            if name == "=":
                if own is None:
                    return None
                return own
            return self.state(where, side, name)

        ent = {
            "vld": 1,
            "nxt": next_state(col["nxt"]),
            "nxt_vic": next_state(col["nxt"] if col["nxt_vic"] == "-" else col["nxt_vic"]),
            "msg0": self.msg(where, col["msg0"]),
            "msg1": self.msg(where, col["msg1"]),
            "sf_op": 0 if col["sf"] == "-" else self.pkg.enum("rw_sfop_e", col["sf"], "SF_", where),
            "sf_pin": int(col["pin"]),
            "slot_op": 0 if col["slot"] == "-" else self.pkg.enum("rw_slotop_e", col["slot"], "SLOT_", where),
            "frel": 0 if col["frel"] == "-" else self.pkg.enum("rw_frel_e", col["frel"], "FREL_", where),
        }
        if ent["sf_pin"] not in (0, 1):
            raise AsmError(where, "pin must be 0 or 1")
        for field in list(TRK_FLAGS.values()) + list(ROW_FLAGS.values()):
            ent[field] = 0
        for flag in [] if col["trk"] == "-" else col["trk"].split("+"):
            if flag not in TRK_FLAGS:
                raise AsmError(where, "unknown tracker action '%s'" % flag)
            ent[TRK_FLAGS[flag]] = 1
        for flag in [] if col["flags"] == "-" else col["flags"].split("+"):
            if flag not in ROW_FLAGS:
                raise AsmError(where, "unknown flag '%s'" % flag)
            ent[ROW_FLAGS[flag]] = 1
        if col["frel"] == "ON_TX":
            link = [m.split(":")[0] for m in (col["msg0"], col["msg1"]) if m.startswith("LNK_")]
            carrier = "LNK_DAT" if "LNK_DAT" in link else (link[0] if link else None)
            if carrier not in (None, "LNK_RSP", "LNK_DAT"):
                raise AsmError(where, "ON_TX release must ride on a LNK_RSP or LNK_DAT message")
        if col["err"] not in self.errors:
            raise AsmError(where, "unknown error code '%s'" % col["err"])
        ent["err"] = self.errors[col["err"]]
        if own is None:
            if (side, code) in self.defaults:
                raise AsmError(where, "duplicate default row for %s" % col["event"])
            self.defaults[(side, code)] = (where, ent)
        else:
            key = (own << self.pkg.params["ECODE_W"]) | code
            if key in self.rows:
                raise AsmError(where, "duplicate row, first at %s" % self.rows[key][0])
            self.rows[key] = (where, ent)

    def image(self):
        """Every index of the table, invalid rows as zero."""
        return [ent for _, ent in self.sourced_image()]

    def sourced_image(self):
        """Every index of the table with the source line of its row."""
        ecode_w = self.pkg.params["ECODE_W"]
        depth = 1 << (self.pkg.params["STATE_W"] + ecode_w)
        image = [(None, None)] * depth
        for key, (where, ent) in self.rows.items():
            image[key] = (where, ent)
        for (side, code), (where, ent) in self.defaults.items():
            for num in self.states[side].values():
                key = (num << ecode_w) | code
                if image[key][1] is None:
                    filled = dict(ent)
                    for field in ("nxt", "nxt_vic"):
                        if filled[field] is None:
                            filled[field] = num
                    image[key] = (where, filled)
        return image


# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------


def pack(pkg, struct, values, where):
    word = 0
    for fname, typ, width in pkg.structs[struct]:
        if typ in pkg.structs:
            val = pack(pkg, typ, values[fname], where)
        else:
            val = values.get(fname, 0)
        if not 0 <= val < (1 << width):
            raise AsmError(where, "field %s value %d does not fit in %d bits" % (fname, val, width))
        word = (word << width) | val
    return word


# -----------------------------------------------------------------------------
# Murphi image for the protocol model
# -----------------------------------------------------------------------------

# Package enums that the model uses, with their section titles
MURPHI_ENUMS = [
    ("rw_ecode_e", "Event codes"),
    ("rw_op_e", "Opcodes"),
    ("rw_oq_e", "Output queues"),
    ("rw_mst_e", "Message state sources"),
    ("rw_sfop_e", "Filter operations"),
    ("rw_slotop_e", "Slot operations"),
    ("rw_frel_e", "Fast release"),
]
RULE = "-- " + "=" * 77
SUBRULE = "-- " + "-" * 77


def leaf_fields(pkg, struct, lsb, prefix):
    """(name, lsb, width) of every leaf field, most significant first."""
    out = []
    pos = lsb + pkg.widths[struct]
    for fname, typ, width in pkg.structs[struct]:
        pos -= width
        name = prefix + fname.rstrip("_").upper()
        if typ in pkg.structs:
            out.extend(leaf_fields(pkg, typ, pos, name + "_"))
        else:
            out.append((name, pos, width))
    return out


def code_names(pkg):
    """Name of every event code, with the filter state of folded bases."""
    enum = pkg.enums["rw_ecode_e"]
    by_value = {val: sym for sym, val in enum.items()}
    values = sorted(by_value)
    names = {}
    for pos, val in enumerate(values):
        nxt = values[pos + 1] if pos + 1 < len(values) else 1 << pkg.params["ECODE_W"]
        if val >= HOME_CODES and nxt - val == len(FST_SUFFIX):
            for fst, off in FST_SUFFIX.items():
                names[val + off] = "%s+%s" % (by_value[val], fst)
        else:
            names[val] = by_value[val]
    return names


def const_block(title, items):
    width = max(len(name) for name, _ in items)
    lines = ["  -- %s" % title]
    for name, val in items:
        lines.append("  %-*s : %d;" % (width, name, val))
    return lines


def murphi(pkg, table, words, src):
    ecode_w = pkg.params["ECODE_W"]
    fields = leaf_fields(pkg, "rw_tent_t", 0, "TE_")
    rsvd = [f for f in fields if f[0] == "TE_RSVD"]
    shift = rsvd[0][2] if rsvd and rsvd[0][1] == 0 else 0
    fields = [(name, lsb - shift, width) for name, lsb, width in fields if name != "TE_RSVD"]
    state_names = {side: {num: name for name, num in table.states[side].items()}
                   for side in table.states}
    codes = code_names(pkg)

    out = [RULE, "-- rw_table.m", "-- Table image generated by scripts/rw_tblasm.py, do not edit",
           RULE, "",
           "-- Assembled from %s. Each word is a table entry without its reserved" % src,
           "-- low bits.", "",
           SUBRULE, "-- Symbols", SUBRULE, "", "const"]
    for side, title in (("home", "Home-proxy states"), ("agent", "Agent-proxy states")):
        items = sorted(table.states[side].items(), key=lambda item: item[1])
        out += const_block(title, items) + [""]
    out += const_block("Error codes", [(name, num) for name, num in table.errors.items()
                                       if name != "-"]) + [""]
    for enum, title in MURPHI_ENUMS:
        items = sorted(pkg.enums[enum].items(), key=lambda item: item[1])
        out += const_block(title, items) + [""]
    layout = []
    for name, lsb, width in fields:
        layout += [(name + "_LSB", lsb), (name + "_W", width)]
    out += const_block("Entry fields", layout) + [""]
    out += const_block("Index", [("TBL_DEPTH", len(words)), ("TBL_CODE_W", ecode_w),
                                 ("TBL_WORD_MAX", (1 << (64 - shift)) - 1)])

    def index_name(index):
        state, code = index >> ecode_w, index & ((1 << ecode_w) - 1)
        if code not in codes:
            return None
        side = side_of(code)
        if state not in state_names[side]:
            return None
        return "%s %s" % (state_names[side][state], codes[code])

    out += ["", SUBRULE, "-- Entries", SUBRULE, "",
            "function tbl_word(index : 0..TBL_DEPTH-1) : 0..TBL_WORD_MAX;", "begin",
            "  switch index"]
    for index, word in enumerate(words):
        if word >> 63:
            out.append("    case %4d: return %18d;  -- %s" % (index, word >> shift, index_name(index)))
    out += ["  else", "    return 0;", "  end;", "end;", "",
            SUBRULE, "-- Reached pairs", SUBRULE, "",
            "-- Covers the pair of an index and fails on an invalid row",
            "procedure tbl_visit(index : 0..TBL_DEPTH-1; valid : boolean);", "begin",
            "  switch index"]
    for index in range(len(words)):
        name = index_name(index)
        if name is None:
            continue
        out += ["    case %d:" % index,
                "      cover \"%s\" true;" % name,
                "      assert valid \"invalid row %s\";" % name]
    out += ["  else", "    assert valid \"invalid row without a name\";", "  end;", "end;"]
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pkg", default="rtl/pkg/rw_pkg.sv")
    parser.add_argument("--pe-pkg", default="rtl/pe/rw_pe_pkg.sv",
                        help="package that holds the load rule, row_refused")
    parser.add_argument("--src", default="table/rw_table.src")
    parser.add_argument("--out", default="table/rw_table.hex")
    parser.add_argument("--murphi", help="also write the image as a Murphi include")
    args = parser.parse_args()
    try:
        pkg = Pkg(args.pkg)
        tbl_w = pkg.widths.get("rw_tent_t")
        if tbl_w != 64:
            raise AsmError(args.pkg, "rw_tent_t is %s bits, expected 64" % tbl_w)
        rule = LoadRule(pkg, args.pe_pkg)
        table = Table(pkg, args.src)
        words = []
        for index, (where, ent) in enumerate(table.sourced_image()):
            if ent is not None and rule.refused(ent):
                raise AsmError(where, "row at index %d is refused at load (%s)" % (index, rule.text))
            words.append(0 if ent is None else pack(pkg, "rw_tent_t", ent, "index %d" % index))
        lines = ["// Generated by scripts/rw_tblasm.py from table/rw_table.src; do not edit"]
        lines += ["%016x" % word for word in words]
        model = murphi(pkg, table, words, args.src) if args.murphi else None
    except (AsmError, OSError, KeyError, ValueError) as exc:
        print("rw_tblasm: error: %s" % exc, file=sys.stderr)
        return 1
    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    if model is not None:
        with open(args.murphi, "w") as out:
            out.write(model)
    valid = sum(1 for word in words if word >> 63)
    print("rw_tblasm: %d valid rows of %d written to %s" % (valid, len(words), args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
