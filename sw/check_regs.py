#!/usr/bin/env python3
"""Check sec_regs.h against sec_defs.vh and the register tables of interface.rst."""

import itertools
import re
import sys

FIELD_GROUPS = {"CTRL": "CTRL", "CMD": "CMD", "STAT": "STATUS", "IRQ": "IRQ_STATUS"}
FIELD_ALIASES = {
    ("CTRL", "FILTERED"): "FILTERED_ERROR",
    ("CMD", "CLASS"): "SWAP_CLASS",
    ("STAT", "STATE"): "TRAIN_STATE",
    ("IRQ", "CADENCE"): "CADENCE_ERR",
}
REGISTER_ALIASES = {"MSE_EQ_THRESH": "MSE_EQ", "MSE_DIV_THRESH": "MSE_DIV"}
SAME_NAME = {"SEC_LIVE_BASE", "SEC_SHADOW_BASE", "SEC_WIN_OFS_W", "SEC_STEP_REGS",
             "SEC_ID_VALUE", "SEC_CTRL_RESET", "SEC_FEXT_FIRST_LAG",
             "SEC_SWAP_RX", "SEC_SWAP_TX", "SEC_SWAP_BOTH"}
SAME_PREFIX = ("SEC_OFS_", "SEC_REG_", "SEC_ST_", "SEC_STEP_RESET_")
STRIDES = ("ECHO", "NEXT", "FEXT", "FFE", "DFE", "THP")


def verilog_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([sS]?)([bdhBDH])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(4), {"b": 2, "d": 10, "h": 16}[match.group(3).lower()])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def read_defs(path):
    values = {}
    for line in open(path):
        match = re.match(r"\s*`define\s+(SEC_\w+)\s+(\S+)", line)
        if match:
            value = verilog_number(match.group(2))
            if value is not None:
                values[match.group(1)] = value
    return values


def read_header(path):
    text = open(path).read().replace("\\\n", " ")
    scope, objects, functions = {"__builtins__": {}}, {}, {}
    for line in text.split("\n"):
        match = re.match(r"\s*#define\s+(SEC_\w+)(\(([^)]*)\))?\s+(.*?)\s*$", line)
        if not match:
            continue
        name, arguments = match.group(1), match.group(3)
        body = re.sub(r"/\*.*?\*/", "", match.group(4))
        body = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b", r"\1", body)
        if arguments is None:
            objects[name] = scope[name] = eval(body, scope)
        else:
            functions[name] = scope[name] = eval(f"lambda {arguments}: {body}", scope)
    return objects, functions


def list_tables(lines):
    """Rows of every list-table, as lists of cell texts."""
    tables, rows, row = [], None, None
    for line in lines:
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        if line and not line[0].isspace():
            rows = None
            continue
        match = re.match(r"\s+\* - ?(.*)$", line)
        if match:
            row = [match.group(1).strip()]
            rows.append(row)
            continue
        match = re.match(r"\s+- ?(.*)$", line)
        if match and row is not None:
            row.append(match.group(1).strip())
        elif line.strip() and row is not None and not line.strip().startswith(":"):
            row[-1] = (row[-1] + " " + line.strip()).strip()
    return tables


def read_interface(path):
    tables = list_tables(open(path).read().split("\n"))
    registers = windows = steps = None
    for rows in tables:
        if rows and rows[0][:4] == ["Addr", "Name", "Bits", "Field"]:
            registers = []
            for row in rows[1:]:
                if row[0]:
                    registers.append({"addr": row[0], "name": row[1], "fields": []})
                registers[-1]["fields"].append(
                    {"bits": row[2], "name": row[3], "access": row[4], "reset": row[5]})
        if rows and rows[0][:3] == ["Offset", "Filter", "Index"]:
            windows = rows[1:]
        if rows and rows[0] == ["Class", "CANCEL", "EQUALIZE", "TRACK"]:
            steps = rows[1:]
    if registers is None or windows is None or steps is None:
        raise SystemExit(f"{path}: register, window or step table not found")
    return registers, windows, steps


def bit_mask(bits):
    high, _, low = bits.partition(":")
    high, low = int(high), int(low or high)
    return low, ((1 << (high - low + 1)) - 1) << low


class Check:
    def __init__(self, objects, functions):
        self.objects, self.functions = objects, functions
        self.used, self.errors, self.count = set(), [], 0

    def equal(self, name, expected, source):
        self.count += 1
        if name not in self.objects:
            self.errors.append(f"{name} is missing (expected {expected:#x} from {source})")
            return
        self.used.add(name)
        if self.objects[name] != expected:
            self.errors.append(f"{name} is {self.objects[name]:#x}, {source} gives {expected:#x}")

    def function(self, name, cases, source):
        self.count += 1
        if name not in self.functions:
            self.errors.append(f"{name}() is missing ({source})")
            return
        self.used.add(name)
        for arguments, expected in cases:
            got = self.functions[name](*arguments)
            if got != expected:
                call = f"{name}({', '.join(map(str, arguments))})"
                self.errors.append(f"{call} is {got:#x}, {source} gives {expected:#x}")
                return


def check_defs(check, defs):
    for name, value in defs.items():
        source = f"sec_defs.vh {name}"
        if name in SAME_NAME or name.startswith(SAME_PREFIX):
            check.equal(name, value, source)
        elif name in (f"SEC_{f}_TAPS" for f in STRIDES):
            check.equal(name.replace("_TAPS", "_STRIDE"), value, source)
        elif name == "SEC_COEF_W":
            check.equal("SEC_COEF_MASK", (1 << value) - 1, source)
        elif name == "SEC_IRQ_W":
            check.equal("SEC_IRQ_ENABLE_ENABLE_MASK", (1 << value) - 1, source)
        else:
            match = re.fullmatch(r"SEC_(CTRL|CMD|STAT|IRQ)_(\w+?)(_LSB)?", name)
            if match:
                group, field = match.group(1), match.group(2)
                field = FIELD_ALIASES.get((group, field), field)
                check.equal(f"SEC_{FIELD_GROUPS[group]}_{field}_SHIFT", value, source)


def check_registers(check, registers):
    for register in registers:
        name = register["name"]
        # STEP_c_h_w is word w of the step row of class c and phase h
        word = re.fullmatch(r"STEP_c_h_(\d)", name)
        key = "STEP" if word else REGISTER_ALIASES.get(name, re.sub(r"(_p|_c_h)$", "", name))
        source = f"interface.rst {name}"

        # Address
        address = re.sub(r"(\d)\(", r"\1 * (", register["addr"].replace("3c", "3 * c"))
        if "+" in address:
            if not word or word.group(1) == "0":
                check.equal(f"SEC_REG_{key}0", int(address.split("+")[0], 16), source)
            if word:
                grid = list(itertools.product(range(5), range(3)))
                w = int(word.group(1))
                cases = [((c, h, w), eval(address, {}, {"c": c, "h": h})) for c, h in grid]
            elif "c" in address:
                grid = list(itertools.product(range(5), range(3)))
                cases = [((c, h), eval(address, {}, {"c": c, "h": h})) for c, h in grid]
            else:
                cases = [((p,), eval(address, {}, {"p": p})) for p in range(4)]
            check.function(f"SEC_REG_{key}", cases, source)
        else:
            check.equal(f"SEC_REG_{key}", int(address, 16), source)

        # Fields
        reset, resettable, writable = 0, True, False
        for field in register["fields"]:
            writable |= field["access"] == "RW"
            gears = re.fullmatch(r"GEAR(\d) to GEAR(\d)", field["name"])
            if gears:
                first = int(gears.group(1))
                spans = [bit_mask(bits.strip()) for bits in field["bits"].split(",")]
                check.function(f"SEC_{key}_GEAR_SHIFT",
                               [((first + g,), low) for g, (low, _) in enumerate(spans)], source)
                check.function(f"SEC_{key}_GEAR_MASK",
                               [((first + g,), mask) for g, (_, mask) in enumerate(spans)], source)
                resettable = False
                continue
            low, mask = bit_mask(field["bits"])
            check.equal(f"SEC_{key}_{field['name']}_SHIFT", low, source)
            check.equal(f"SEC_{key}_{field['name']}_MASK", mask, source)
            # a / b: the DFE build's reset, then the THP build's
            builds = re.fullmatch(r"([0-9A-Fa-f]+) / ([0-9A-Fa-f]+)", field["reset"])
            if builds:
                reset |= (int(builds.group(1), 16) << low) & mask
                thp_reset = (int(builds.group(2), 16) << low) & mask
                check.equal(f"SEC_{key}_THP_RESET", thp_reset, source)
            elif re.fullmatch(r"[0-9A-Fa-f]+", field["reset"]):
                reset |= (int(field["reset"], 16) << low) & mask
                # a per-build reset kept in the header must equal the one value
                if f"SEC_{key}_THP_RESET" in check.objects:
                    check.equal(f"SEC_{key}_THP_RESET", (int(field["reset"], 16) << low) & mask, source)
            else:
                resettable = False
        if name == "ID":
            check.equal("SEC_ID_VALUE", reset, source)
        elif resettable and writable:
            check.equal(f"SEC_{key}_RESET", reset, source)


def check_windows(check, windows):
    for offsets, filter_name, index in windows:
        key = filter_name.split()[0].upper()
        source = f"interface.rst window {filter_name}"
        start, end = (int(text.strip(" `"), 16) for text in offsets.split("to"))
        check.equal(f"SEC_OFS_{key}", start, source)
        # The training feedback set has the precoder's layout
        stride = check.objects.get(f"SEC_{'THP' if key == 'TRAINING' else key}_STRIDE", 0)
        lags = range(check.objects.get("SEC_FEXT_FIRST_LAG", 0),
                     check.objects.get("SEC_FEXT_FIRST_LAG", 0) + stride)
        taps = range(1, stride + 1) if key in ("DFE", "THP", "TRAINING") else range(stride)
        if key == "FEXT":
            grid = [(p, s, l) for p in range(4) for s in range(3) for l in lags]
            names = "p", "s", "l"
        elif key == "NEXT":
            grid = [(p, s, k) for p in range(4) for s in range(3) for k in taps]
            names = "p", "s", "k"
        else:
            grid = [(p, k) for p in range(4) for k in taps]
            names = "p", "k"
        cases = [(point, start + eval(index, {}, dict(zip(names, point)))) for point in grid]
        if any(word > end for _, word in cases):
            check.errors.append(f"{source}: index runs past {end:#x}")
        check.function(f"SEC_{key}_WORD", cases, source)


def check_steps(check, steps):
    for row in steps:
        match = re.fullmatch(r".*\((\d)\)", row[0])
        if not match:
            check.errors.append(f"interface.rst step table: no class number in '{row[0]}'")
            continue
        for h, gears in enumerate(row[1:]):
            shifts = [int(text) for text in gears.split(",")]
            if len(shifts) != 8:
                check.errors.append(f"interface.rst step table: {len(shifts)} gears in '{row[0]}'")
                continue
            for w in range(2):
                value = sum(shift << (8 * g) for g, shift in enumerate(shifts[4 * w:4 * w + 4]))
                check.equal(f"SEC_STEP_RESET_{2 * (3 * int(match.group(1)) + h) + w}", value,
                            f"interface.rst step table {row[0]}")


def main(argv):
    if len(argv) != 3:
        print("usage: check_regs.py sec_regs.h sec_defs.vh interface.rst", file=sys.stderr)
        return 2
    objects, functions = read_header(argv[0])
    check = Check(objects, functions)
    check_defs(check, read_defs(argv[1]))
    registers, windows, steps = read_interface(argv[2])
    check_registers(check, registers)
    check_windows(check, windows)
    check_steps(check, steps)

    for name in sorted(set(objects) | set(functions)):
        if name not in check.used:
            check.errors.append(f"{name} matches nothing in sec_defs.vh or interface.rst")
    for error in check.errors:
        print(f"regs_header: {error}")
    print(f"regs_header: {check.count} checks, {len(check.errors)} mismatches")
    return 1 if check.errors or not check.count else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
