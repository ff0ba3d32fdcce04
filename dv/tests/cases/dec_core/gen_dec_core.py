#!/usr/bin/env python3
# =============================================================================
# gen_dec_core.py : codewords and channel values for the decoder core test
# =============================================================================
#
# Writes, for each case, NAME.cw.hex (codeword bits) and NAME.ch.hex (6-bit
# channel values as 8-bit two's complement), one value a line, column-major:
# line c * Zc + i holds bit or value i of base-graph column c. Punctured
# columns 0 and 1 carry channel value 0. With --check the files are compared
# with the ones already written.

import argparse
import os
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph

HERE = os.path.dirname(os.path.abspath(__file__))

NCOL = {1: 68, 2: 52}
KB = {1: 22, 2: 10}
CH_MAX = 31

# -----------------------------------------------------------------------------
# Cases: name, base graph, lifting size, noise deviation, seed
# -----------------------------------------------------------------------------
CASES = [
    ("bg1_z7", 1, 7, 0.60, 11),
    ("bg2_z5", 2, 5, 0.60, 12),
    ("bg1_z32", 1, 32, 0.60, 13),
    ("bg2_z32", 2, 32, 0.60, 14),
    ("bg1_z24", 1, 24, 0.30, 15),
    ("bg2_z26", 2, 26, 1.40, 16),
    ("bg2_z2", 2, 2, 0.50, 17),
]


def set_index(zc):
    for index, sizes in enumerate(getZarray()):
        if zc in sizes:
            return index
    raise ValueError(f"no lifting set holds Zc = {zc}")


def syndrome_ok(base, zc, cw):
    rows, cols = base.shape
    for r in range(rows):
        acc = np.zeros(zc, dtype=int)
        for c in range(cols):
            v = int(base[r, c])
            if v >= 0:
                acc ^= np.roll(cw[c * zc:(c + 1) * zc], -(v % zc)).astype(int)
        if acc.any():
            return False
    return True


def make_case(bg, zc, sigma, seed):
    rng = np.random.default_rng(seed)
    base = _load_basegraph(set_index(zc), bg)
    msg = rng.integers(0, 2, KB[bg] * zc)
    cw = _encode_thangaraj(base, zc, msg).astype(np.int64)
    if not syndrome_ok(base, zc, cw):
        raise RuntimeError(f"BG{bg} Zc {zc}: encoder output fails the parity check")

    # BPSK over AWGN, LLR scaled so that a clean bit reads about 8
    y = (1 - 2 * cw) + rng.normal(0.0, sigma, cw.size)
    llr = 2.0 * y / (sigma * sigma)
    scale = 8.0 / (2.0 / (sigma * sigma))
    ch = np.clip(np.rint(llr * scale), -CH_MAX, CH_MAX).astype(np.int64)
    ch[:2 * zc] = 0
    return cw, ch


def render(values, fmt):
    return "".join(fmt(v) + "\n" for v in values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    failed = False
    for name, bg, zc, sigma, seed in CASES:
        cw, ch = make_case(bg, zc, sigma, seed)
        files = {
            f"{name}.cw.hex": render(cw, lambda v: f"{v:01x}"),
            f"{name}.ch.hex": render(ch, lambda v: f"{v & 0xFF:02x}"),
        }
        for file_name, text in files.items():
            path = os.path.join(HERE, file_name)
            if args.check:
                with open(path) as handle:
                    if handle.read() != text:
                        print(f"{file_name}: differs from the generator")
                        failed = True
            else:
                with open(path, "w") as handle:
                    handle.write(text)
        errors = int(np.sum((ch[2 * zc:] < 0) != (cw[2 * zc:] == 1)))
        print(f"{name}: BG{bg} Zc {zc} sigma {sigma}, {errors} hard-decision errors")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
