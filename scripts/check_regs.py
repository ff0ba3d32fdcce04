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

# Status codes: the enum of the package against the header's code values
codes = {}
found = re.search(r"typedef enum logic \[\d+:0\] \{(.*?)\} status_code_e;", package, re.S)
if found:
    codes = {name: int(value) for name, value in re.findall(r"ST_(\w+)\s*=\s*\d+'d(\d+)", found.group(1))}
sw_codes = {name: int(value) for name, value in re.findall(r"#define SK_CODE_(\w+)\s+(\d+)u", header)}
for name in sorted(set(codes) | set(sw_codes)):
    if codes.get(name) is None or codes.get(name) != sw_codes.get(name):
        print(f"code {name}: rtl {codes.get(name)} header {sw_codes.get(name)}")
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

# Soft-buffer format and levels: descriptor dw10 and dw11, header dw0, dw6 and dw7
def package_int(name):
    found = re.search(rf"localparam (?:int|logic) {name}\s*=\s*(?:1'b)?(\d+);", package)
    return int(found.group(1)) if found else None

mag_w = package_int("MAG_W")
sb_levels = package_int("SB_LEVELS")
level_index = r"\[(\d+)\+(\d+)\*i\+:MAG_W\]"
positions = {
    "desc": (re.search(r"d\.sb_format\s*=\s*raw\[(\d+)\];", package),
             re.search(rf"d\.sb_levels\[i\]\s*=\s*raw{level_index};", package)),
    "hdr_pack": (re.search(r"raw\[(\d+)\]\s*=\s*h\.sb_format;", package),
                 re.search(rf"raw{level_index}\s*=\s*h\.sb_levels\[i\];", package)),
    "hdr_unpack": (re.search(r"h\.sb_format\s*=\s*raw\[(\d+)\];", package),
                   re.search(rf"h\.sb_levels\[i\]\s*=\s*raw{level_index};", package)),
}
header_bits = {field: re.search(rf"raw\[(\d+)\]\s*=\s*h\.{field};", package)
               for field in ("bg", "pending", "write_error", "zero_old")}
ncb_values = (1, 31, 32, 33, 63, 64, 65, 1056, 2112, 25344)

probe = """#include <stddef.h>
#include <stdio.h>
#include "sk_ldpc_regs.h"
_Static_assert(sizeof(sk_desc_t) == SK_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(sk_cpl_t) == SK_CPL_BYTES, "record size");
int main(void)
{
    printf("desc_word %u\\n", (unsigned)(offsetof(sk_desc_t, sb_word0) / 4u));
    printf("desc_format %u\\n", SK_DESC_SB_FORMAT(1u));
    printf("hdr_word %u\\n", SK_HDR_LEVEL_WORD);
    printf("hdr_format %u\\n", SK_HDR_SB_FORMAT);
    printf("hdr_bg %u\\nhdr_pending %u\\n", SK_HDR_BG, SK_HDR_PENDING);
    printf("hdr_write_error %u\\nhdr_zero_old %u\\n", SK_HDR_WRITE_ERROR, SK_HDR_ZERO_OLD);
    printf("nibble %u\\nlevels %u\\n", SK_SB_FORMAT_NIBBLE, SK_SB_LEVELS);
    for (unsigned i = 1; i < SK_SB_LEVELS; i++) {
        printf("level_word%u %u\\n", i, SK_SB_LEVEL_WORD(i));
        printf("level_mask%u %u\\n", i, SK_SB_LEVEL(i, ~0u));
        printf("level_get%u %u\\n", i, SK_SB_LEVEL_GET(SK_SB_LEVEL(i, 21u), i));
    }
    printf("desc_et_word %u\\ndesc_et_layer %u\\n",
           (unsigned)(offsetof(sk_desc_t, word0) / 4u), SK_DESC_ET_LAYER);
    printf("desc_stored %u\\n", SK_DESC_STORED);
    printf("desc_trace %u\\n", SK_DESC_TRACE);
    printf("desc_trace_lo %u %u\\n", (unsigned)(offsetof(sk_desc_t, trace_addr_lo) / 4u),
           SK_DESC_TRACE_ADDR_LO(0xFFFFFFFFFFull));
    printf("desc_trace_hi %u %u\\n", (unsigned)(offsetof(sk_desc_t, trace_addr_hi) / 4u),
           SK_DESC_TRACE_ADDR_HI(0xFFFFFFFFFFull));
    printf("desc_trace_split %u %u\\n", SK_DESC_TRACE_ADDR_LO(0x1234567880ull),
           SK_DESC_TRACE_ADDR_HI(0x1234567880ull));
    unsigned unsat_mask = 0, flips_mask = 0;
    for (unsigned bit = 0; bit < 32; bit++) {
        unsat_mask |= SK_TRACE_UNSAT(1u << bit) ? 1u << bit : 0u;
        flips_mask |= SK_TRACE_FLIPS(1u << bit) ? 1u << bit : 0u;
    }
    printf("trace_fields %u %u %u\\n", unsat_mask, flips_mask, SK_TRACE_FLIPS(0xFFFFFFFFu));
    printf("trace_sizes %u %u %u %u\\n", SK_TRACE_BYTES, SK_TRACE_ALIGN, SK_TRACE_WORDS,
           SK_TRACE_BEATS);
    sk_cpl_t record = {0};
    unsigned stop_mask = 0, index_mask = 0;
    for (unsigned bit = 0; bit < 32; bit++) {
        record.word2 = 1u << bit;
        stop_mask |= SK_CPL_STOP_POS(&record) ? 1u << bit : 0u;
        index_mask |= SK_CPL_RING_INDEX(&record) ? 1u << bit : 0u;
    }
    printf("cpl_word %u\\n", (unsigned)(offsetof(sk_cpl_t, word2) / 4u));
    unsigned trace_error_mask = 0;
    for (unsigned bit = 0; bit < 32; bit++) {
        record.word1 = 1u << bit;
        trace_error_mask |= SK_CPL_TRACE_ERROR(&record) ? 1u << bit : 0u;
    }
    printf("cpl_trace_error %u %u\\n", (unsigned)(offsetof(sk_cpl_t, word1) / 4u),
           trace_error_mask);
    printf("cpl_stop_pos %u\\ncpl_ring_index %u\\n", stop_mask, index_mask);
    printf("version %u %u %u\\n", SK_VERSION_VALUE, SK_VERSION_MAJOR(SK_VERSION_VALUE),
           SK_VERSION_MINOR(SK_VERSION_VALUE));
    printf("pos100 %u %u\\npos101 %u %u\\n", SK_SOFT4_BYTE(100), SK_SOFT4_SHIFT(100),
           SK_SOFT4_BYTE(101), SK_SOFT4_SHIFT(101));
    static const unsigned ncb[] = {""" + ", ".join(map(str, ncb_values)) + """};
    for (unsigned n = 0; n < sizeof ncb / sizeof ncb[0]; n++)
        printf("size%u %u %u %u\\n", ncb[n], sk_soft_bytes(ncb[n]),
               sk_soft_format_bytes(ncb[n], SK_SB_FORMAT_BYTE),
               sk_soft_format_bytes(ncb[n], SK_SB_FORMAT_NIBBLE));
    return 0;
}
"""
with tempfile.TemporaryDirectory() as build:
    source = f"{build}/probe.c"
    open(source, "w").write(probe)
    result = subprocess.run(["gcc", "-std=c11", "-Wall", "-Wextra", "-Werror", "-Isw",
                             "-o", f"{build}/probe", source])
    output = subprocess.run([f"{build}/probe"], capture_output=True, text=True).stdout \
        if result.returncode == 0 else ""
if result.returncode != 0:
    errors += 1
sw_soft = {line.split()[0]: [int(value) for value in line.split()[1:]]
           for line in output.splitlines()}

def sw_value(name, index=0):
    return sw_soft[name][index] if name in sw_soft else None

def compare(name, rtl_value, sw_value_seen):
    global errors
    if rtl_value is None or rtl_value != sw_value_seen:
        print(f"{name}: rtl {rtl_value} header {sw_value_seen}")
        errors += 1

def rtl_field(lsb, width):
    return (lsb // 32, ((1 << width) - 1) << (lsb % 32)) if lsb is not None and width else None

compare("constant SB_FORMAT_NIBBLE", package_int("SB_FORMAT_NIBBLE"), sw_value("nibble"))
compare("constant SB_LEVELS", sb_levels, sw_value("levels"))
soft_fields = 0
for place, (format_bit, levels) in positions.items():
    word = sw_value("desc_word" if place == "desc" else "hdr_word")
    if place == "desc":
        sw_format = (word, sw_value("desc_format"))
    else:
        sw_format = (0, sw_value("hdr_format"))
    compare(f"field {place} sb_format (word, mask)",
            rtl_field(int(format_bit.group(1)) if format_bit else None, 1), sw_format)
    soft_fields += 1
    for i in range(1, sb_levels or 0):
        lsb = int(levels.group(1)) + int(levels.group(2)) * i if levels else None
        level_word = sw_value(f"level_word{i}")
        sw_level = (word + level_word if None not in (word, level_word) else None,
                    sw_value(f"level_mask{i}"))
        compare(f"field {place} L{i} (word, mask)", rtl_field(lsb, mag_w), sw_level)
        soft_fields += 1
for i in range(1, sb_levels or 0):
    compare(f"field L{i} read back", 21, sw_value(f"level_get{i}"))
for field, found in header_bits.items():
    compare(f"field hdr {field} (word, mask)",
            rtl_field(int(found.group(1)) if found else None, 1), (0, sw_value(f"hdr_{field}")))

# Layer-level termination: descriptor et_layer and record stop_pos
def field_width(text):
    return int(text) if text.isdigit() else package_int(text)

found = re.search(r"d\.et_layer\s*=\s*raw\[(\d+)\];", package)
compare("field desc et_layer (word, mask)", rtl_field(int(found.group(1)) if found else None, 1),
        (sw_value("desc_et_word"), sw_value("desc_et_layer")))
found = re.search(r"d\.stored\s*=\s*raw\[(\d+)\];", package)
compare("field desc stored (word, mask)", rtl_field(int(found.group(1)) if found else None, 1),
        (sw_value("desc_et_word"), sw_value("desc_stored")))
record_fields = {"stop_pos": "cpl_stop_pos", "ring_index": "cpl_ring_index"}
for field, probe_name in record_fields.items():
    found = re.search(rf"raw\[(\d+)\+:(\w+)\]\s*=\s*job\.{field};", package)
    rtl_value = rtl_field(int(found.group(1)), field_width(found.group(2))) if found else None
    compare(f"field cpl {field} (word, mask)", rtl_value, (sw_value("cpl_word"), sw_value(probe_name)))

# Convergence trace: descriptor trace and trace_addr, record trace_error,
# trace word fields and sizes
def package_value(name, depth=0):
    found = re.search(rf"localparam (?:int|logic \[[^\]]+\]) {name}\s*=\s*([^;]+);", package)
    if not found or depth > 8:
        return None
    text = re.sub(r"\d+'d(\d+)", r"\1", found.group(1)).replace("$clog2", "clog2").replace("/", "//")
    values = {}
    for word in set(re.findall(r"\b[A-Z][A-Z0-9_]*\b", text)):
        values[word] = package_value(word, depth + 1)
        if values[word] is None:
            return None
    return eval(text, {"clog2": lambda x: (x - 1).bit_length()}, values)

trace_fields = 0

def trace_compare(name, rtl_value, sw_value_seen):
    global trace_fields
    trace_fields += 1
    compare(name, rtl_value, sw_value_seen)

found = re.search(r"d\.trace\s*=\s*raw\[(\d+)\];", package)
trace_compare("field desc trace (word, mask)", rtl_field(int(found.group(1)) if found else None, 1),
              (sw_value("desc_et_word"), sw_value("desc_trace")))
found = re.search(r"d\.trace_addr\s*=\s*\{raw\[(\d+)\+:(\d+)\],\s*raw\[(\d+)\+:(\d+)\]\};", package)
trace_compare("field desc trace_addr low (word, mask)",
              rtl_field(int(found.group(3)), int(found.group(4))) if found else None,
              (sw_value("desc_trace_lo"), sw_value("desc_trace_lo", 1)))
trace_compare("field desc trace_addr high (word, mask)",
              rtl_field(int(found.group(1)), int(found.group(2))) if found else None,
              (sw_value("desc_trace_hi"), sw_value("desc_trace_hi", 1)))
trace_compare("trace_addr 0x1234567880 split", [0x34567880, 0x12], sw_soft.get("desc_trace_split"))
trace_compare("field cpl trace_error (word, mask)", rtl_field(package_int("CPL_TRACE_ERROR"), 1),
              (sw_value("cpl_trace_error"), sw_value("cpl_trace_error", 1)))

# trace_word_t is packed, so its first field is the upper one
found = re.search(r"typedef struct packed \{\s*logic \[(\w+)-1:0\] (\w+);\s*"
                  r"logic \[(\w+)-1:0\] (\w+);\s*\} trace_word_t;", package)
word_masks = {}
if found and None not in (package_value(found.group(1)), package_value(found.group(3))):
    lower_w = package_value(found.group(3))
    word_masks = {found.group(4): (1 << lower_w) - 1,
                  found.group(2): ((1 << package_value(found.group(1))) - 1) << lower_w,
                  "flips read back": (1 << package_value(found.group(1))) - 1}
trace_compare("trace word unsat mask", word_masks.get("unsat"), sw_value("trace_fields"))
trace_compare("trace word flips mask", word_masks.get("flips"), sw_value("trace_fields", 1))
trace_compare("trace word flips read back", word_masks.get("flips read back"),
              sw_value("trace_fields", 2))

sizes = [package_value(name) for name in ("TRACE_BYTES", "TRACE_ALIGN_W", "TRACE_WORDS",
                                          "TRACE_BEATS", "AXI_LEN_TRACE")]
if None not in sizes and sizes[4] + 1 == sizes[3]:
    rtl_sizes = [sizes[0], 1 << sizes[1], sizes[2], sizes[3]]
else:
    rtl_sizes = None
trace_compare("trace bytes, alignment, words and beats", rtl_sizes, sw_soft.get("trace_sizes"))

# VERSION: value, and the fields read back from it
release = [package_value(name) for name in ("VERSION_VALUE", "RELEASE_MAJOR", "RELEASE_MINOR")]
compare("VERSION value and fields", release if None not in release else None, sw_soft.get("version"))

compare("position 100 of a 4-bit buffer", (82, 0), (sw_value("pos100"), sw_value("pos100", 1)))
compare("position 101 of a 4-bit buffer", (82, 4), (sw_value("pos101"), sw_value("pos101", 1)))
for ncb in ncb_values:
    expected = [32 * (1 + -(-ncb // 32)), 32 * (1 + -(-ncb // 32)), 32 * (1 + -(-ncb // 64))]
    compare(f"soft-buffer bytes at Ncb {ncb}", expected, sw_soft.get(f"size{ncb}"))

print(f"register header: {len(rtl)} registers, {len(bits)} bits, {len(flags)} flags, "
      f"{len(codes)} codes, {len(tb_fields)} TB fields, {soft_fields} soft-buffer fields, "
      f"{2 + len(record_fields)} descriptor and record fields, {trace_fields} trace fields, "
      f"{errors} errors")
sys.exit(1 if errors or not rtl or not bits or not flags or not codes else 0)
