# =============================================================================
# sk_model.py : ctypes binding of the bit-true model
# =============================================================================
import ctypes
import os
import subprocess

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
SCHED_PKG = os.path.join(REPO, "rtl", "gen", "sk_sched_pkg.sv")

# Status codes and flag bits
DECODED, INVALID, NO_DATA, LENGTH_ERROR, DEADLINE_SKIP, BANK_INVALID, NO_BUFFER = range(7)
FL_CRC_FAIL = 4
FL_NOT_CONFIRMED = 5
FL_EARLY_TERM = 6
FL_CAPPED = 7
FL_ZERO_OLD = 8
FL_READ_ERROR = 9
FL_WRITE_ERROR = 10
FL_LATE = 11
FL_HDR_REJECT = 12
FL_TB_CLOSED = 13
FL_TB_CRC_FAIL = 14
FL_TB_INCOMPLETE = 15

# Transport-block contexts
TB_CONTEXTS = 4

# Convergence trace: word i - 1 holds flips(i) in bits 31:15, unsat(i) in 14:0
TRACE_WORDS = 32
TRACE_UNSAT_BITS = 15

# Offset image formats
FORMAT_0_BYTES = 5152
FORMAT_1_BYTES = 10272

# Soft-buffer formats and what a job leaves in its buffer
SB_FORMAT_BYTE = 0
SB_FORMAT_NIBBLE = 1
SB_UNTOUCHED, SB_WRITTEN, SB_FLUSHED = range(3)

# Injected soft-buffer errors and packet outcomes
RERR_NONE, RERR_DATA, RERR_HEADER = range(3)
WERR_NONE, WERR_DATA, WERR_HEADER, WERR_FINAL = range(4)
PKT_OK, PKT_NONE, PKT_LENGTH = range(3)

_INT = ctypes.c_int
_U64 = ctypes.c_uint64
_U32 = ctypes.c_uint32

_SIGNATURES = {
    "sk_model_init": (_INT, [ctypes.c_char_p, _INT, _INT, _INT]),
    "sk_model_error": (ctypes.c_char_p, []),
    "sk_model_reset": (None, []),
    "sk_model_verbose": (_INT, [_INT]),
    "sk_model_t_start": (_INT, []),
    "sk_model_period": (_INT, [_INT, _INT]),
    "sk_model_tail": (_INT, [_INT, _INT]),
    "sk_model_decode_time": (_INT, [_INT, _INT, _INT]),
    "sk_model_timing_check": (_INT, [_INT, _INT, _INT]),
    "sk_model_sched_w": (_INT, [_INT, _INT, _INT]),
    "sk_model_zc_set": (_INT, [_INT]),
    "sk_model_shift": (_INT, [_INT, _INT, _INT]),
    "sk_model_graph_edges": (_INT, [_INT]),
    "sk_model_edge_row": (_INT, [_INT, _INT]),
    "sk_model_edge_col": (_INT, [_INT, _INT]),
    "sk_model_graph_rows": (_INT, [_INT]),
    "sk_model_row_order": (_INT, [_INT, _INT]),
    "sk_model_row_deg": (_INT, [_INT, _INT]),
    "sk_model_read_edge": (_INT, [_INT, _INT, _INT]),
    "sk_model_ofs_clear": (None, []),
    "sk_model_ofs_byte": (None, [_INT, _INT]),
    "sk_model_ofs_crc": (_U32, [_INT]),
    "sk_model_ofs_commit": (_INT, [_INT, _U32, _INT]),
    "sk_model_ofs_invalidate": (None, [_INT]),
    "sk_model_ofs_valid": (_INT, [_INT]),
    "sk_model_ofs_format": (_INT, [_INT]),
    "sk_model_ofs_get": (_INT, [_INT, _INT, _INT, _INT]),
    "sk_model_sb_set": (None, [_U64, _INT, _INT]),
    "sk_model_sb_get": (_INT, [_U64, _INT]),
    "sk_model_sb_forget": (None, [_U64]),
    "sk_model_sb_quantize": (_INT, [_INT] * 8),
    "sk_model_sb_dequantize": (_INT, [_INT] * 8),
    "sk_model_sb_levels_valid": (_INT, [_INT] * 7),
    "sk_model_job_open": (_INT, [_INT] * 10 + [_U64] + [_INT] * 5 + [_U64]),
    "sk_model_job_llr_block": (None, [_INT, ctypes.c_void_p, _INT]),
    "sk_model_job_packet": (None, [_INT, _INT]),
    "sk_model_job_inject": (None, [_INT, _INT, _INT]),
    "sk_model_job_tb": (None, [_INT] * 5),
    "sk_model_job_et_layer": (None, [_INT, _INT]),
    "sk_model_job_stored": (None, [_INT, _INT]),
    "sk_model_job_sb_format": (None, [_INT] * 9),
    "sk_model_job_trace": (None, [_INT, _INT, _U64]),
    "sk_model_job_trace_word": (_U32, [_INT, _INT]),
    "sk_model_job_trace_running": (_U32, [_INT, _INT, _INT]),
    "sk_model_job_prepare": (_INT, [_INT]),
    "sk_model_job_finish": (_INT, [_INT, _U64, _INT]),
    "sk_model_job_close": (None, [_INT]),
    "sk_model_job_out_beat": (_U64, [_INT, _INT]),
    "sk_model_tb_step": (_INT, [_INT]),
    "sk_model_tb_reset": (None, []),
    "sk_model_tb_open": (_INT, [_INT]),
}

for _name in ("valid", "status", "iters", "cap", "rows", "k0", "kprime", "cycles", "decoded",
              "et_iter", "stop_pos", "out_bits", "out_beats", "sb_mode", "sb_bytes", "filler_first",
              "filler_count", "writes", "share_bits", "is_stored", "traced"):
    _SIGNATURES["sk_model_job_" + _name] = (_INT, [_INT])
for _name in ("pos", "value", "new_sum", "covered", "combined", "hard_bit", "sb_byte",
              "write_iter", "write_row", "write_col", "write_cycle", "writes_upto"):
    _SIGNATURES["sk_model_job_" + _name] = (_INT, [_INT, _INT])
_SIGNATURES["sk_model_job_app_load"] = (_INT, [_INT, _INT, _INT])
_SIGNATURES["sk_model_job_write_lane"] = (_INT, [_INT, _INT, _INT])


def build_library(out_dir):
    os.makedirs(out_dir, exist_ok=True)
    target = os.path.join(out_dir, "libsk_model.so")
    source = os.path.join(HERE, "sk_model.c")
    newest = max(os.path.getmtime(source), os.path.getmtime(os.path.join(HERE, "sk_model.h")))
    if not os.path.exists(target) or os.path.getmtime(target) < newest:
        # Checks run in parallel and may rebuild at once, so each builds its
        # own file and renames it into place whole.
        partial = "%s.%d" % (target, os.getpid())
        subprocess.run(["gcc", "-O2", "-fPIC", "-shared", "-o", partial, source], check=True)
        os.replace(partial, target)
    return target


class Model:
    def __init__(self, lanes=384, zc_max=384, e_max=32768, sched=None, build_dir=None,
                 library=None):
        """library names a prebuilt model, whose missing entry points are left unbound."""
        if library is None:
            build_dir = build_dir or os.environ.get("SK_BUILD", os.path.join(REPO, "build", "model"))
            library = build_library(build_dir)
        self.lib = ctypes.CDLL(library)
        for name, (restype, argtypes) in _SIGNATURES.items():
            fn = getattr(self.lib, name, None)
            if fn is None:
                continue
            fn.restype = restype
            fn.argtypes = argtypes
        sched = sched or os.environ.get("SK_SCHED_PKG", SCHED_PKG)
        if self.lib.sk_model_init(sched.encode(), lanes, zc_max, e_max) != 0:
            raise RuntimeError(self.lib.sk_model_error().decode())

    def __getattr__(self, name):
        return getattr(self.lib, "sk_model_" + name)

    def load_offsets(self, bank, image, image_format=None):
        """Stage an image and load it with its own CRC; the format follows its length by default."""
        if image_format is None:
            image_format = 1 if len(image) == FORMAT_1_BYTES else 0
        self.lib.sk_model_ofs_clear()
        for i, v in enumerate(image):
            self.lib.sk_model_ofs_byte(i, int(v))
        crc = self.lib.sk_model_ofs_crc(image_format)
        return self.lib.sk_model_ofs_commit(bank, crc, image_format)

    def open_job(self, job_id=0, bg=1, zc=16, qm=2, e=400, rv=0, ncb=None, filler=0, crc_type=0,
                 llr_scale=16, sb_addr=0x10000, new_data=1, et_enable=0, min_iter=1, max_iter=8,
                 ofs_bank=0, deadline=(1 << 64) - 1, sb_format=SB_FORMAT_BYTE, levels=None,
                 et_layer=0, stored=0, trace=0, trace_addr=0):
        """Opens a job; levels are L1..L7 of a 4-bit buffer (sb_format 1)."""
        bgi = 0 if bg == 1 else 1
        if ncb is None:
            ncb = (66 if bg == 1 else 50) * zc
        h = self.lib.sk_model_job_open(job_id, bgi, zc, qm, e, rv, ncb, filler, crc_type,
                                       llr_scale, sb_addr, new_data, et_enable, min_iter,
                                       max_iter, ofs_bank, deadline)
        if h >= 0 and (sb_format != SB_FORMAT_BYTE or levels is not None):
            self.lib.sk_model_job_sb_format(h, sb_format, *_level_args(levels))
        if h >= 0 and et_layer:
            self.lib.sk_model_job_et_layer(h, et_layer)
        if h >= 0 and stored:
            self.lib.sk_model_job_stored(h, stored)
        if h >= 0 and (trace or trace_addr):
            self.lib.sk_model_job_trace(h, trace, trace_addr)
        return h

    def stop_pos(self, h):
        """Schedule position of the last row run; R - 1 for an end at an iteration boundary."""
        return self.lib.sk_model_job_stop_pos(h)

    def layer_deferred(self, h):
        """1 when the counter was at R before a layer-level stop that min_iter held back."""
        return self.lib.sk_model_job_layer_deferred(h)

    def sched_w(self, bg, rows, pos):
        """W: last write of schedule position pos from its iteration start (graph index 0 or 1)."""
        return self.lib.sk_model_sched_w(bg, rows, pos)

    def trace(self, h):
        """The 32 words of a finished job's trace."""
        return [self.lib.sk_model_job_trace_word(h, i) for i in range(TRACE_WORDS)]

    def quantize(self, value, levels):
        return self.lib.sk_model_sb_quantize(int(value), *_level_args(levels))

    def dequantize(self, code, levels):
        return self.lib.sk_model_sb_dequantize(int(code), *_level_args(levels))

    def levels_valid(self, levels):
        return bool(self.lib.sk_model_sb_levels_valid(*_level_args(levels)))

    def sb_image(self, h):
        """Expected soft-buffer image of a job, header beat first."""
        count = self.lib.sk_model_job_sb_bytes(h)
        return np.array([self.lib.sk_model_job_sb_byte(h, i) for i in range(count)], dtype=np.uint8)

    def sb_store(self, addr, count):
        """The model's own soft-buffer bytes at addr."""
        return np.array([self.lib.sk_model_sb_get(addr, i) for i in range(count)], dtype=np.uint8)

    def set_llr(self, h, llr):
        buf = np.ascontiguousarray(np.asarray(llr, dtype=np.int8))
        self.lib.sk_model_job_llr_block(h, buf.ctypes.data, len(buf))

    def out_bits(self, h):
        n = self.lib.sk_model_job_out_bits(h)
        words = [self.lib.sk_model_job_out_beat(h, b) for b in range((n + 63) // 64)]
        bits = np.zeros(n, dtype=np.uint8)
        for i in range(n):
            bits[i] = (words[i >> 6] >> (i & 63)) & 1
        return bits


def _level_args(levels):
    if levels is None:
        return [0] * 7
    levels = [int(v) for v in levels]
    if len(levels) != 7:
        raise ValueError("a level table holds L1 to L7")
    return levels


def offset_image(table):
    """Bank image from per-graph arrays table[bg] of shape (20, edges), bg 1 and 2."""
    nibbles = np.concatenate([np.asarray(table[1], dtype=np.uint8).ravel(),
                              np.asarray(table[2], dtype=np.uint8).ravel()])
    image = np.zeros(FORMAT_0_BYTES, dtype=np.uint8)
    for i, v in enumerate(nibbles):
        image[i >> 1] |= (int(v) & 15) << (4 * (i & 1))
    return image


def uniform_image(value):
    return offset_image({1: np.full((20, 316), value), 2: np.full((20, 197), value)})


def weight_code(eighths):
    """Weight code of a weight given in eighths (8 = 1.0 is code 0)."""
    return (int(eighths) & 15) ^ 8


def entry_image(offsets, weights):
    """Format-1 image from per-graph offsets and weights in eighths, each of shape (20, edges)."""
    entries = []
    for bg in (1, 2):
        offset = np.asarray(offsets[bg], dtype=np.int64).ravel() & 15
        code = (np.asarray(weights[bg], dtype=np.int64).ravel() & 15) ^ 8
        entries.append((code << 4) | offset)
    entries = np.concatenate(entries)
    image = np.zeros(FORMAT_1_BYTES, dtype=np.uint8)
    image[:len(entries)] = entries
    return image


def uniform_entry_image(offset, eighths):
    shapes = {1: (20, 316), 2: (20, 197)}
    return entry_image({bg: np.full(shape, offset) for bg, shape in shapes.items()},
                       {bg: np.full(shape, eighths) for bg, shape in shapes.items()})
