#!/usr/bin/env python3
# ============================================================================
# check_regs_header.py : compare the register include with the C header
# ============================================================================

import argparse
import re
import sys

LOCALPARAM = re.compile(
    r"^\s*localparam\s+(?:integer\s+|\[\s*\d+\s*:\s*\d+\s*\]\s*)?"
    r"(PCPM_\w+)\s*=\s*([^;]+);")
DEFINE = re.compile(r"^\s*#define\s+(PCPM_\w+)\s+(\S+)\s*(?:/\*.*)?$")
COMMENT = re.compile(r"^\s*//\s?(.*)$")
RANGE = re.compile(r"\[([^\]]+)\]")


def verilog_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(-?)(?:(\d+)?'([hdb]))?([0-9a-fA-F]+)", text)
    if not match:
        raise ValueError(f"cannot read Verilog value {text!r}")
    sign, _, base, digits = match.groups()
    radix = {"h": 16, "d": 10, "b": 2, None: 10}[base]
    value = int(digits, radix)
    return -value if sign else value


def c_value(text):
    text = text.strip().rstrip("uUlL")
    if text.startswith("(") and text.endswith(")"):
        text = text[1:-1]
    return int(text, 0)


def read_verilog(path):
    params = {}
    fields = {}
    block = []
    with open(path) as handle:
        for line in handle:
            comment = COMMENT.match(line)
            if comment:
                block.append(comment.group(1))
                continue
            match = LOCALPARAM.match(line)
            if match:
                params[match.group(1)] = verilog_value(match.group(2))
                if block:
                    record_fields(" ".join(block), fields)
            block = []
    return params, fields


def record_fields(text, fields):
    # "NAME, NAME: [hi:lo] meaning, [bit] meaning" above a reset value
    head, colon, body = text.partition(":")
    if not colon or not re.fullmatch(r"[A-Z0-9_, ]+", head.strip()):
        return
    bits = 0
    for spec in RANGE.findall(body):
        parts = spec.split(":")
        if not all(part.strip().isdigit() for part in parts):
            return
        high = int(parts[0])
        low = int(parts[-1])
        bits |= ((1 << (high - low + 1)) - 1) << low
    if bits:
        for name in head.split(","):
            fields[name.strip()] = bits


def read_header(path):
    defines = {}
    with open(path) as handle:
        for line in handle:
            match = DEFINE.match(line)
            if match:
                try:
                    defines[match.group(1)] = c_value(match.group(2))
                except ValueError:
                    pass
    return defines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vh", default="rtl/include/pcpm_regs.vh")
    parser.add_argument("--header", default="sw/pcpm_regs.h")
    args = parser.parse_args()

    params, fields = read_verilog(args.vh)
    defines = read_header(args.header)
    passed = 0
    failed = 0

    def check(ok, message):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL: {message}")

    # Every address, field position and reset value of the include
    for name, value in sorted(params.items()):
        if name not in defines:
            check(False, f"{name} missing from {args.header}")
        else:
            check(defines[name] == value,
                  f"{name}: {args.vh} has {value:#x}, "
                  f"{args.header} has {defines[name]:#x}")

    # No address or reset value that the include does not have
    for name in sorted(defines):
        if re.match(r"PCPM_(A|R)_", name) or name.endswith("_VALUE"):
            check(name in params, f"{name} is only in {args.header}")

    # Addresses word aligned, inside 12 bits and distinct
    addresses = {n: v for n, v in params.items() if n.startswith("PCPM_A_")}
    for name, value in sorted(addresses.items()):
        check(value % 4 == 0 and 0 <= value < 4096,
              f"{name} = {value:#x} is not a word address in 12 bits")
    seen = {}
    for name, value in sorted(addresses.items()):
        check(value not in seen, f"{name} and {seen.get(value)} share {value:#x}")
        seen.setdefault(value, name)

    # Reset values inside their documented fields
    for name, bits in sorted(fields.items()):
        reset_name = "PCPM_R_" + name
        if reset_name in params:
            value = params[reset_name]
            check(value & ~bits == 0,
                  f"{reset_name} = {value:#x} sets bits outside its fields")

    # Header field shifts agree with the include's field positions
    for header_name, param_name in (("PCPM_ST_ACQ_SHIFT", "PCPM_ST_ACQ_LSB"),
                                    ("PCPM_ST_FRM_SHIFT", "PCPM_ST_FRM_LSB")):
        check(defines.get(header_name) == params.get(param_name),
              f"{header_name} differs from {param_name}")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
