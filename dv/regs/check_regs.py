#!/usr/bin/env python3
"""Compare the C register header with the register map of rtl/sl_defs.vh."""

import re
import sys

DEFS = "rtl/sl_defs.vh"
HEADER = "sw/sl_ddrc_regs.h"

# Definitions outside the register map that software needs as well
EXTRA = re.compile(r"^SL_(CMD_\w+|ECC_(OK|CE|UE|MISADDR|POISON)|NUM_PORTS|NUM_SC|NUM_BANKS|"
                   r"INIT_STEPS|SLOTS|SLOT_FREE|SLOT_MIT)$")

GUARD = "SL_DDRC_REGS_H"


def fail(message):
    print(f"check_regs: {message}")
    print("TEST FAILED errors=1 checks=0")
    sys.exit(1)


def verilog_value(text):
    """Return ('field', hi, lo) or ('value', n)."""
    text = text.strip()
    field = re.fullmatch(r"(\d+):(\d+)", text)
    if field:
        return ("field", int(field.group(1)), int(field.group(2)))
    sized = re.fullmatch(r"(\d+)'([hdb])([0-9a-fA-F_]+)", text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(2)]
        return ("value", int(sized.group(3).replace("_", ""), base))
    if re.fullmatch(r"\d+", text):
        return ("value", int(text))
    return None


def read_defs(path):
    wanted = {}
    in_map = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if "Register map" in line:
                in_map = True
            match = re.match(r"\s*`define\s+(SL_\w+)\b\s*(.*?)\s*(//.*)?$", line)
            if not match:
                continue
            name = match.group(1)
            if not (in_map or EXTRA.match(name)):
                continue
            if not match.group(2):
                fail(f"{path}:{number}: `{name} has no value")
            if name in wanted:
                fail(f"{path}:{number}: `{name} defined twice")
            value = verilog_value(match.group(2))
            if value is None:
                fail(f"{path}:{number}: cannot parse `{name} {match.group(2)}`")
            wanted[name] = value
    return wanted


def read_header(path):
    found = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = re.match(r"\s*#define\s+(SL_\w+)(\(?)\s*(.*?)\s*(/[/*].*)?$", line)
            if not match:
                continue
            name, function_like, body = match.groups()[:3]
            if function_like or name == GUARD:
                continue
            body = body.strip()
            while body.startswith("(") and body.endswith(")"):
                body = body[1:-1].strip()
            number_match = re.fullmatch(r"(0[xX][0-9a-fA-F]+|\d+)[uUlL]*", body)
            if not number_match:
                fail(f"{path}:{number}: {name} is not a plain number ({body})")
            if name in found:
                fail(f"{path}:{number}: {name} defined twice")
            found[name] = int(number_match.group(1), 0)
    return found


def main():
    defs_path = sys.argv[1] if len(sys.argv) > 1 else DEFS
    header_path = sys.argv[2] if len(sys.argv) > 2 else HEADER
    wanted = read_defs(defs_path)
    header = read_header(header_path)
    if not wanted or not header:
        fail("nothing to compare")
    used = set()
    checks = 0
    errors = []

    def expect(name, value):
        nonlocal checks
        checks += 1
        used.add(name)
        if name not in header:
            errors.append(f"{name} missing from the header")
        elif header[name] != value:
            errors.append(f"{name} is {header[name]:#x} in the header, {value:#x} in the RTL")

    for name, value in sorted(wanted.items()):
        if value[0] == "field":
            hi, lo = value[1], value[2]
            expect(name + "_SHIFT", lo)
            expect(name + "_MASK", ((1 << (hi - lo + 1)) - 1) << lo)
            if name in header:
                errors.append(f"{name} is a field: the header must use _SHIFT and _MASK")
        elif name + "_SHIFT" in header:
            expect(name + "_SHIFT", value[1])
            expect(name + "_MASK", 1 << value[1])
            if name in header:
                errors.append(f"{name} is a bit: the header must use _SHIFT and _MASK")
        else:
            expect(name, value[1])

    for name in sorted(set(header) - used):
        errors.append(f"{name} in the header has no counterpart in the RTL")

    for message in errors:
        print(f"check_regs: {message}")
    if errors:
        print(f"TEST FAILED errors={len(errors)} checks={checks}")
        sys.exit(1)
    print(f"TEST PASSED checks={checks}")


if __name__ == "__main__":
    main()
