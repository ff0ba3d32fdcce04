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

# Status flags: flag k of the package sits above the status code
code_w = re.search(r"typedef enum logic \[(\d+):0\] \{\s*ST_DECODED", package)
code_w = int(code_w.group(1)) + 1 if code_w else None
flags = {name: int(value) for name, value in re.findall(r"localparam int FL_(\w+)\s*=\s*(\d+);", package)}
sw_flags = {name: int(value) for name, value in
            re.findall(r"#define SK_FLAG_(\w+)\s+\(1u\s*<<\s*(\d+)\)", header)}
for name in sorted(set(flags) | set(sw_flags)):
    rtl_bit = flags[name] + code_w if name in flags and code_w else None
    if rtl_bit is None or rtl_bit != sw_flags.get(name):
        print(f"flag {name}: rtl status bit {rtl_bit} header {sw_flags.get(name)}")
        errors += 1

# Transport-block fields: descriptor dw5 and record dw3 share one layout
tb_fields = {"tb_mark": "MARK", "tb_context": "CONTEXT", "cb_index": "CB_INDEX", "cb_count": "CB_COUNT"}
for field, macro in tb_fields.items():
    found = re.search(rf"#define SK_TB_{macro}(?:\(\w\))?\s+\(.*?<<\s*(\d+)\)", header)
    sw_shift = int(found.group(1)) if found else None
    found = re.search(rf"d\.{field}\s*=\s*raw\[(\d+)", package)
    desc_shift = int(found.group(1)) - 5 * 32 if found else None
    found = re.search(rf"raw\[(\d+)(?:\+:\w+)?\]\s*=\s*job\.desc\.{field};", package)
    cpl_shift = int(found.group(1)) - 3 * 32 if found else None
    if sw_shift is None or desc_shift != sw_shift or cpl_shift != sw_shift:
        print(f"field {field}: rtl dw5 bit {desc_shift} dw3 bit {cpl_shift} header {sw_shift}")
        errors += 1

found = re.search(r"localparam int TB_CONTEXTS\s*=\s*(\d+);", package)
rtl_value = int(found.group(1)) if found else None
found = re.search(r"#define SK_TB_CONTEXTS\s+(\d+)u", header)
if rtl_value is None or rtl_value != (int(found.group(1)) if found else None):
    print(f"constant TB_CONTEXTS: rtl {rtl_value} header {found.group(1) if found else None}")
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

print(f"register header: {len(rtl)} registers, {len(bits)} bits, {len(flags)} flags, "
      f"{len(tb_fields)} TB fields, {errors} errors")
sys.exit(1 if errors or not rtl or not bits or not flags else 0)
