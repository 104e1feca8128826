#!/usr/bin/env python3
# =============================================================================
# rw_regcheck.py
# Check the C register header against the packages
# =============================================================================

import re
import sys

CFG_PKG = "rtl/pkg/rw_cfg_pkg.sv"
PKG = "rtl/pkg/rw_pkg.sv"
CSR_PKG = "rtl/pkg/rw_csr_pkg.sv"
HEADER = "sw/rw_ccb_regs.h"

PREFIX = "RW_CCB_"

# Package constants that software never sees
NOT_IN_HEADER = {
    "PADDR_W": "bus width, fixed by APB3",
    "PDATA_W": "bus width, fixed by APB3",
    "VERSION_VALUE": "depends on the size set, read from VERSION",
}

# -----------------------------------------------------------------------------
# SystemVerilog constants
# -----------------------------------------------------------------------------


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def full_set(text):
    # Keep the else branch of `ifdef RW_REDUCED, which is the full size set
    return re.sub(r"`ifdef\s+RW_REDUCED.*?`else(.*?)`endif", r"\1", text, flags=re.S)


def sv_number(match):
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(1).lower()]
    return str(int(match.group(2).replace("_", ""), base))


def evaluate(expr, env):
    expr = re.sub(r"\d*'([hdbo])([0-9a-fA-F_]+)", sv_number, expr)
    expr = re.sub(r"\b\w+'\(", "(", expr)
    expr = expr.replace("$clog2", "clog2")
    for name in sorted(set(re.findall(r"\b[A-Za-z_]\w*\b", expr)), key=len, reverse=True):
        if name == "clog2":
            continue
        if name not in env:
            raise KeyError(name)
        expr = re.sub(r"\b%s\b" % name, str(env[name]), expr)
    expr = expr.replace("/", "//")
    conditional = re.fullmatch(r"\s*(.+?)\s*\?\s*(.+?)\s*:\s*(.+?)\s*", expr)
    if conditional:
        expr = "((%s) if (%s) else (%s))" % (conditional.group(2), conditional.group(1), conditional.group(3))
    return int(eval(expr, {"__builtins__": {}, "clog2": lambda n: max(0, (n - 1).bit_length())}))


def localparams(text, env):
    order = []
    pattern = r"localparam\s+(?:[\w:]+\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);"
    for name, expr in re.findall(pattern, text):
        env[name] = evaluate(expr, env)
        order.append(name)
    return order


# -----------------------------------------------------------------------------
# Packed struct layout
# -----------------------------------------------------------------------------


def dim_width(dims, env):
    width = 1
    for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", dims):
        width *= abs(evaluate(high, env) - evaluate(low, env)) + 1
    return width


def type_widths(text, env):
    widths = {"logic": 1, "bit": 1}
    for dims, name in re.findall(r"typedef\s+logic\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*;", text):
        widths[name] = dim_width(dims, env)
    for dims, name in re.findall(r"typedef\s+enum\s+logic\s*(\[[^\]]*\])\s*\{[^}]*\}\s*(\w+)\s*;", text):
        widths[name] = dim_width(dims, env)
    structs = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, flags=re.S):
        fields = []
        for ftype, dims, fname in re.findall(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*;", body):
            fields.append((fname, widths[ftype] * dim_width(dims, env), ftype))
        structs[name] = fields
        widths[name] = sum(width for _, width, _ in fields)
    return widths, structs


def layout(struct, structs, widths, prefix=""):
    # First member is the most significant
    result = {}
    msb = widths[struct]
    for fname, width, ftype in structs[struct]:
        lsb = msb - width
        name = prefix + fname.rstrip("_").upper()
        result[name] = (lsb, width)
        if ftype in structs:
            for sub, (sub_lsb, sub_width) in layout(ftype, structs, widths).items():
                result[name + "_" + sub] = (lsb + sub_lsb, sub_width)
        msb = lsb
    return result


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------


def header_defines(text):
    defines = {}
    for name, value in re.findall(r"^\s*#define\s+(\w+)[ \t]+([^\n]+)$", text, flags=re.M):
        value = re.sub(r"/\*.*?\*/", "", value).strip().strip("()")
        match = re.fullmatch(r"(0[xX][0-9a-fA-F]+|\d+)[uUlL]*", value)
        if not match:
            raise ValueError("cannot read #define %s %s" % (name, value))
        defines[name] = int(match.group(1), 0)
    return defines


def expected_header(csr_env, csr_order, tent):
    expect = {}
    for name in csr_order:
        if name in NOT_IN_HEADER or name.endswith("_W"):
            continue
        value = csr_env[name]
        if name.startswith("REG_"):
            expect[PREFIX + name[4:] + "_OFS"] = value
        elif name.endswith("_LSB"):
            field = name[:-4]
            expect[PREFIX + field + "_SHIFT"] = value
            expect[PREFIX + field + "_MASK"] = ((1 << csr_env[field + "_W"]) - 1) << value
        elif name.endswith("_RST"):
            expect[PREFIX + name[:-4] + "_RESET"] = value
        else:
            expect[PREFIX + name] = value
    for field, (lsb, width) in tent.items():
        expect[PREFIX + "TENT_" + field + "_SHIFT"] = lsb
        expect[PREFIX + "TENT_" + field + "_MASK"] = ((1 << width) - 1) << lsb
    return expect


# -----------------------------------------------------------------------------
# Register fields
# -----------------------------------------------------------------------------


def field_errors(csr_env, csr_order):
    # Fields are matched to the longest register name that prefixes them, so
    # TBL_DATA_LO_DATA belongs to TBL_DATA_LO and ERR_STAT_TBL to ERR_STAT
    registers = sorted((name[4:] for name in csr_order if name.startswith("REG_")), key=len, reverse=True)
    used = {}
    errors = []
    for name in csr_order:
        if not name.endswith("_LSB"):
            continue
        field = name[:-4]
        register = next((reg for reg in registers if field.startswith(reg + "_")), None)
        if register is None:
            errors.append("%s names no register" % field)
            continue
        lsb = csr_env[name]
        width = csr_env.get(field + "_W", 0)
        if width < 1 or lsb + width > 32:
            errors.append("%s (bits %d, width %d) does not fit a 32-bit register" % (field, lsb, width))
            continue
        mask = ((1 << width) - 1) << lsb
        for other, other_mask in used.get(register, []):
            if mask & other_mask:
                errors.append("%s overlaps %s" % (field, other))
        used.setdefault(register, []).append((field, mask))
    return errors


def main():
    try:
        env = {}
        cfg = full_set(strip_comments(open(CFG_PKG).read()))
        localparams(cfg, env)
        pkg = strip_comments(open(PKG).read())
        localparams(pkg, env)
        widths, structs = type_widths(pkg, env)
        tent = layout("rw_tent_t", structs, widths)
        csr_env = dict(env)
        csr_order = localparams(full_set(strip_comments(open(CSR_PKG).read())), csr_env)
        header = sys.argv[1] if len(sys.argv) > 1 else HEADER
        defines = header_defines(open(header).read())
    except (OSError, KeyError, ValueError, SyntaxError) as error:
        print("regcheck: FAIL, cannot read the sources: %s" % error)
        return 1

    if widths["rw_tent_t"] != 64:
        print("regcheck: FAIL, rw_tent_t is %d bits" % widths["rw_tent_t"])
        return 1

    expect = expected_header(csr_env, csr_order, tent)
    errors = field_errors(csr_env, csr_order)
    for name, value in sorted(expect.items()):
        if name not in defines:
            errors.append("%s missing from the header" % name)
        elif defines[name] != value:
            errors.append("%s is 0x%x in the header, 0x%x in the package" % (name, defines[name], value))
    for name in sorted(defines):
        if name.startswith(PREFIX) and name not in expect:
            errors.append("%s has no package constant" % name)

    for error in errors:
        print("regcheck: " + error)
    if errors or not expect:
        print("regcheck: FAIL, %d mismatches" % len(errors))
        return 1
    print("regcheck: PASS, %d constants match" % len(expect))
    return 0


if __name__ == "__main__":
    sys.exit(main())
