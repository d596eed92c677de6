#!/usr/bin/env python3
"""Check that the C register header agrees with the SystemVerilog register package."""

import re
import sys

# Names in the package whose header name is not DTX_ plus the package name
RENAMED = {"REG_ADDR_W": None}

# Header constants that repeat values of dtx_pkg, checked against these values
PKG_VALUES = {
    "DTX_CFG_GLOBAL": 0, "DTX_CFG_PARSE_TCAM": 1, "DTX_CFG_PARSE_ACTION": 2, "DTX_CFG_XBAR": 3,
    "DTX_CFG_HASH": 4, "DTX_CFG_TABLE": 5, "DTX_CFG_ACTION": 6, "DTX_CFG_EMIT": 7,
    "DTX_CFG_CSUM": 8, "DTX_GLOBAL_PARSE_START": 0, "DTX_GLOBAL_FIRST_TABLE": 1,
    "DTX_GLOBAL_HDR_GROWTH": 2,
}


def sv_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        return int(match.group(3), base)
    return int(text, 0)


def c_value(text):
    text = text.strip()
    if text.startswith("(") or not re.fullmatch(r"(0x[0-9a-fA-F]+|\d+)[uU]?", text):
        return None
    return int(text.rstrip("uU"), 0)


def main():
    pkg_path, header_path = sys.argv[1], sys.argv[2]
    package = {}
    for match in re.finditer(r"localparam\s+[^;=]*?\b(\w+)\s*=\s*([^;]+);", open(pkg_path).read()):
        package[match.group(1)] = sv_value(match.group(2))
    header = {}
    for match in re.finditer(r"^#define\s+(\w+)\s+(.+?)\s*$", open(header_path).read(), re.M):
        header[match.group(1)] = match.group(2)

    checked = 0
    errors = 0
    for name, value in sorted(package.items()):
        c_name = RENAMED.get(name, "DTX_" + name)
        if c_name is None:
            continue
        if c_name not in header:
            print(f"  missing {c_name} (package {name} = {value:#x})")
            errors += 1
            continue
        got = c_value(header[c_name])
        if got != value:
            print(f"  {c_name} = {header[c_name]}, package {name} = {value:#x}")
            errors += 1
        checked += 1
    for c_name, value in PKG_VALUES.items():
        if c_value(header.get(c_name, "")) != value:
            print(f"  {c_name} differs from dtx_pkg ({value})")
            errors += 1
        checked += 1
    print(f"  {checked} constants compared, {errors} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
