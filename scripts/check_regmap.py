#!/usr/bin/env python3
# ============================================================================
# check_regmap.py : compare sw/dbk_regs.h with the SV register package
# ============================================================================

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SV_FILES = [ROOT / "rtl/common/dbk_reg_pkg.sv", ROOT / "rtl/common/dbk_pkg.sv"]
HEADER = ROOT / "sw/dbk_regs.h"

SV_PARAM = re.compile(r"^\s*localparam\s+(?:addr_t|int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);")
SV_ENUM = re.compile(r"^\s*(RUN_\w+)\s*=\s*([^,\s]+),?\s*$")
C_DEFINE = re.compile(r"^#define\s+DBK_(\w+)\s+(\S+)\s*$")
C_MACRO = re.compile(r"^#define\s+DBK_\w+\(")


def sv_value(text):
    text = text.replace("_", "").strip()
    sized = re.fullmatch(r"\d+'([hdb])([0-9a-fA-F]+)", text)
    if sized:
        base = {"h": 16, "d": 10, "b": 2}[sized.group(1)]
        return int(sized.group(2), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def c_value(text):
    text = text.rstrip("uU")
    try:
        return int(text, 0)
    except ValueError:
        return None


def stray_define(line):
    return line.startswith("#define") and not C_MACRO.match(line) and "DBK_REGS_H" not in line


def read_constants(path, pattern, convert, unparsed, errors):
    """Name and value of every line that matches pattern. A line for which
    unparsed() holds and that does not match is an error."""
    constants = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = pattern.match(line)
        if match:
            value = convert(match.group(2))
            if value is None:
                errors.append(f"{path.name}:{number}: value not parsed: {line.strip()}")
            else:
                constants[match.group(1)] = value
        elif unparsed(line):
            errors.append(f"{path.name}:{number}: line not parsed: {line.strip()}")
    return constants


def main():
    errors = []

    # Register package constants and the run-state encoding
    text = SV_FILES[0].read_text()
    if "endpackage" not in text:
        errors.append(f"{SV_FILES[0].name}: no endpackage, file incomplete")
    package = read_constants(SV_FILES[0], SV_PARAM, sv_value, lambda line: "localparam" in line,
                             errors)
    for line in SV_FILES[1].read_text().splitlines():
        match = SV_ENUM.match(line)
        if match:
            package[match.group(1)] = sv_value(match.group(2))

    header = read_constants(HEADER, C_DEFINE, c_value, stray_define, errors)

    if len(package) < 80:
        errors.append(f"only {len(package)} package constants found")

    for name, value in sorted(package.items()):
        if name not in header:
            errors.append(f"DBK_{name} missing from the header")
        elif header[name] != value:
            errors.append(f"DBK_{name} = {header[name]:#x}, package has {value:#x}")
    for name in sorted(set(header) - set(package)):
        errors.append(f"DBK_{name} has no constant in the package")

    for error in errors:
        print("ERROR:", error)
    print(f"{len(package)} package constants, {len(header)} header constants, {len(errors)} errors")
    print("TEST PASSED" if not errors else "TEST FAILED")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
