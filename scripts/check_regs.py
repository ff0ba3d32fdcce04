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

print(f"register header: {len(rtl)} registers, {errors} errors")
sys.exit(1 if errors or not rtl else 0)
