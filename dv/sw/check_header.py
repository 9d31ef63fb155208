#!/usr/bin/env python3
# =============================================================================
# check_header.py : C register header against the register package
# =============================================================================
"""The header's values come from the C compiler, the package's from its
sized literals. Every register offset, reset word and field position of the
package must appear in the header with the same value."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "rfl_regs.h"
PACKAGE = ROOT / "rtl" / "rfl_reg_pkg.sv"


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def header_values(work):
    macros = subprocess.run(["gcc", "-dM", "-E", str(HEADER)], check=True,
                            capture_output=True, text=True).stdout
    names = [m.group(1) for m in re.finditer(r"^#define (RFL_\w+) ", macros, re.M)
             if not m.group(1).endswith("_H")]
    source = work / "dump.c"
    lines = ['#include <stdio.h>', f'#include "{HEADER}"', "int main(void) {"]
    lines += [f'  printf("%s %llu\\n", "{n}", (unsigned long long)({n}));' for n in names]
    lines += ["  return 0;", "}"]
    source.write_text("\n".join(lines) + "\n")
    binary = work / "dump"
    subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-o",
                    str(binary), str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return {name: int(value) for name, value in (line.split() for line in output.splitlines())}


def package_values():
    text = PACKAGE.read_text()
    expected = {}
    for name, value in re.findall(r"localparam logic \[ApbAddrWidth-1:0\] Reg(\w+)\s*=\s*12'h(\w+);",
                                  text):
        expected["RFL_REG_" + re.sub(r"_0$", "0", snake(name))] = int(value.replace("_", ""), 16)
    for name, value in re.findall(r"localparam logic \[ApbDataWidth-1:0\] (\w+)Reset\s*=\s*32'h(\w+);",
                                  text):
        expected["RFL_" + snake(name) + "_RESET"] = int(value.replace("_", ""), 16)
    for name, value in re.findall(r"localparam int unsigned (\w+)Lsb\s*=\s*(\d+);", text):
        expected["RFL_" + snake(name) + "_SHIFT"] = int(value)
    return expected


def main():
    with tempfile.TemporaryDirectory() as work:
        header = header_values(Path(work))
    expected = package_values()
    errors = 0
    for name, value in sorted(expected.items()):
        if name not in header:
            print(f"missing in the header: {name} (package value {value:#x})")
            errors += 1
        elif header[name] != value:
            print(f"{name}: header {header[name]:#x}, package {value:#x}")
            errors += 1
    print(f"{len(expected)} package values compared, {errors} mismatches")
    return 1 if errors or not expected else 0


if __name__ == "__main__":
    sys.exit(main())
