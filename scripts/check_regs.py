#!/usr/bin/env python3
# =============================================================================
# check_regs.py : software header against the RTL register map
# =============================================================================
import re
import subprocess
import sys
import tempfile

rtl = dict(re.findall(r"localparam logic \[APB_ADDR_W-1:0\] REG_(\w+)\s*=\s*12'h([0-9A-Fa-f]+);",
                      open("rtl/sk_pkg.sv").read()))
header = open("sw/sk_ldpc_regs.h").read()
sw = dict(re.findall(r"#define SK_REG_(\w+)\s+0x([0-9A-Fa-f]+)u", header))

errors = 0
for name in sorted(set(rtl) | set(sw)):
    if name not in rtl or name not in sw or int(rtl[name], 16) != int(sw[name], 16):
        print(f"register {name}: rtl {rtl.get(name)} header {sw.get(name)}")
        errors += 1

# Control and status bits, and the offset image constants
package = open("rtl/sk_pkg.sv").read()
bits = {f"{group}_{name}": int(value) for group, name, value in
        re.findall(r"localparam int (CTRL|STAT|OFS_CTRL)_(\w+)\s*=\s*(\d+);", package)}
sw_bits = {}
for group, name, value in re.findall(r"#define SK_(CTRL|STATUS|OFS_CTRL)_(\w+?)(?:\(\w\))?\s+"
                                     r"\(.*?<<\s*(\d+)\)", header):
    sw_bits[f"{'STAT' if group == 'STATUS' else group}_{name}"] = int(value)
for name in sorted(set(bits) | set(sw_bits)):
    if bits.get(name) != sw_bits.get(name):
        print(f"bit {name}: rtl {bits.get(name)} header {sw_bits.get(name)}")
        errors += 1

constants = {"OFS_IMAGE0_BYTES": r"localparam int OFS_IMAGE0_BYTES\s*=\s*(\d+);",
             "OFS_IMAGE1_BYTES": r"localparam int OFS_IMAGE1_BYTES\s*=\s*(\d+);",
             "OFS_FORMAT1_TAG": r"OFS_FORMAT1_TAG\s*=\s*8'h([0-9A-Fa-f]+);"}
for name, pattern in constants.items():
    found = re.search(pattern, package)
    rtl_value = int(found.group(1), 16 if name.endswith("TAG") else 10) if found else None
    found = re.search(rf"#define SK_{name}\s+(0x[0-9A-Fa-f]+|\d+)u", header)
    sw_value = int(found.group(1), 0) if found else None
    if rtl_value is None or rtl_value != sw_value:
        print(f"constant {name}: rtl {rtl_value} header {sw_value}")
        errors += 1

probe = """#include "sk_ldpc_regs.h"
_Static_assert(sizeof(sk_desc_t) == SK_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(sk_cpl_t) == SK_CPL_BYTES, "record size");
"""
with tempfile.NamedTemporaryFile("w", suffix=".c", delete=False) as source:
    source.write(probe)
result = subprocess.run(["gcc", "-std=c11", "-Wall", "-Wextra", "-Werror", "-Isw",
                         "-fsyntax-only", source.name])
if result.returncode != 0:
    errors += 1

print(f"register header: {len(rtl)} registers, {len(bits)} bits, {errors} errors")
sys.exit(1 if errors or not rtl or not bits else 0)
