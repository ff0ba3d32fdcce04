#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : py3gpp cross-check of rate recovery and test vectors
# =============================================================================
#
# Checks the bit-true model's position map, deinterleaving, repetition sums,
# filler handling and shift tables against py3gpp, then writes the codeword
# vectors that the top-level testbench reads with $readmemh. With --check the
# vectors are only compared with the committed files.

import argparse
import os
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZlist, nrDLSCHInfo
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _lift_basegraph, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import _rateRecover, nrRateRecoverLDPC

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import sk_model  # noqa: E402

# -----------------------------------------------------------------------------
# Code parameters, written out from 3GPP TS 38.212 independently of the model
# -----------------------------------------------------------------------------
KB = {1: 22, 2: 10}
NCOL = {1: 66, 2: 50}
K0_NUM = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
CRC_NAME = {1: "24A", 2: "24B", 3: "16"}
CRC_LEN = {0: 0, 1: 24, 2: 24, 3: 16}
MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
VECTOR_MAGIC = 0x534B5643
HEADER_WORDS = 16


def lifting_set(zc):
    for index, base in enumerate(SET_BASES):
        z = base
        while z <= 384:
            if z == zc:
                return index
            z *= 2
    raise ValueError(zc)


def k0_of(bg, rv, ncb, zc):
    return (K0_NUM[bg][rv] * ncb // (NCOL[bg] * zc)) * zc


# -----------------------------------------------------------------------------
# Encoding
# -----------------------------------------------------------------------------
# nrLDPCEncode picks the lifting set from K for BG2 with K <= 640 and then
# fails, so below that the codeword is formed from py3gpp's own base-graph
# tables and encoder with the set of Zc. Every codeword is checked with H.
def encode(bg, zc, block):
    kb = KB[bg]
    matrix = _load_basegraph(lifting_set(zc), bg)
    bits = np.where(block < 0, 0, block).astype(float)
    parts = _gen_submat(matrix, kb, zc, bg)
    full = _encode(bits, *parts).astype(np.int8)
    try:
        public = nrLDPCEncode(block.reshape(-1, 1).astype(np.int8), bg)[:, 0]
        expected = full[2 * zc:].copy()
        expected[:len(block) - 2 * zc][block[2 * zc:] < 0] = -1
        if not np.array_equal(public, expected):
            raise AssertionError(f"nrLDPCEncode differs for BG{bg} Zc {zc}")
    except ValueError:
        pass
    h = _lift_basegraph(matrix, zc)
    if np.any((h @ full.astype(int)) % 2):
        raise AssertionError(f"codeword of BG{bg} Zc {zc} fails its parity checks")
    return full


def info_block(rng, bg, zc, filler, crc_type):
    k = KB[bg] * zc
    kprime = k - filler
    payload = rng.integers(0, 2, kprime - CRC_LEN[crc_type])
    if crc_type:
        data = nrCRCEncode(payload.reshape(-1, 1), CRC_NAME[crc_type])[:, 0]
    else:
        data = payload
    block = np.concatenate([data, -np.ones(filler, dtype=int)]).astype(int)
    return block


# -----------------------------------------------------------------------------
# Rate matching, channel and quantization
# -----------------------------------------------------------------------------
def rate_match(codeword, bg, zc, e, rv, qm, ncb, block):
    """Bit-interleaved f from the codeword, fillers marked -1, through py3gpp."""
    d = codeword[2 * zc:].astype(int)
    d[:len(block) - 2 * zc][block[2 * zc:] < 0] = -1
    if ncb == NCOL[bg] * zc:
        return nrRateMatchLDPC(d.reshape(-1, 1), e, rv, MODULATION[qm], 1).astype(int)
    # nrRateMatchLDPC always takes Ncb = N, so a limited buffer goes through its
    # inner walk with the buffer cut to Ncb
    return _rateMatch(d[:ncb], e, k0_of(bg, rv, ncb, zc), ncb, qm).astype(int)


def awgn_llr(rng, bits, es_n0_db):
    """Per-bit LLRs of Gray QPSK over AWGN, positive for bit 0."""
    n0 = 10 ** (-es_n0_db / 10)
    amplitude = 1 / np.sqrt(2)
    y = amplitude * (1 - 2 * bits) + rng.normal(0, np.sqrt(n0 / 2), len(bits))
    return 4 * amplitude * y / n0


def quantize(llr, step):
    return np.clip(np.round(llr / step), -127, 127).astype(int)


# -----------------------------------------------------------------------------
# Cross-checks against the model
# -----------------------------------------------------------------------------
class Checker:
    def __init__(self, model):
        self.model = model
        self.passed = 0
        self.failed = 0
        self.notes = []

    def expect(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", text)

    def run_model(self, bg, zc, qm, e, rv, ncb, filler, values, scale=16):
        h = self.model.open_job(bg=bg, zc=zc, qm=qm, e=e, rv=rv, ncb=ncb, filler=filler,
                                llr_scale=scale, max_iter=1)
        self.model.set_llr(h, values)
        self.model.job_prepare(h)
        return h

    def position_map(self, bg, zc, qm, e, rv, ncb, filler):
        """Labels each codeword position, rate-matches the labels with py3gpp and
        compares them with the model's map(k) through the deinterleaver."""
        k = KB[bg] * zc
        n = NCOL[bg] * zc
        labels = np.arange(n) + 1
        labels[k - filler - 2 * zc:k - 2 * zc] = -1
        if ncb == n:
            f = nrRateMatchLDPC(labels.reshape(-1, 1), e, rv, MODULATION[qm], 1).astype(int) - 1
        else:
            f = _rateMatch(labels[:ncb], e, k0_of(bg, rv, ncb, zc), ncb, qm).astype(int) - 1
        h = self.run_model(bg, zc, qm, e, rv, ncb, filler, np.zeros(e, dtype=int))
        ok = self.model.job_valid(h) == 1
        hh = e // qm
        model_map = np.array([self.model.job_pos(h, i) for i in range(e)])
        stream_map = np.empty(e, dtype=int)
        for i in range(qm):
            stream_map[np.arange(hh) * qm + i] = model_map[i * hh + np.arange(hh)]
        ok = ok and np.array_equal(stream_map, f)
        ok = ok and self.model.job_k0(h) == k0_of(bg, rv, ncb, zc)
        self.model.job_close(h)
        self.expect(ok, f"position map BG{bg} Zc {zc} Qm {qm} E {e} rv {rv} Ncb {ncb} F {filler}")

    def recovery(self, rng, bg, zc, qm, e, rv, ncb, filler, public=None):
        """Random channel values through py3gpp's rate recovery against the
        model's new sums, combined values and APP bank load."""
        k = KB[bg] * zc
        n = NCOL[bg] * zc
        llr = rng.integers(-128, 128, e)
        scale = int(rng.integers(1, 256))
        values = np.clip((llr * scale + 8) >> 4, -31, 31)
        kd = k - 2 * zc - filler
        if public is not None:
            reference = nrRateRecoverLDPC(values.astype(float), public[0], public[1], rv,
                                          MODULATION[qm], 1, 1)[:, 0]
        else:
            info = {"K": k, "Zc": zc, "F": filler, "N": n}
            l_len = ncb - filler
            if e > l_len and e % l_len == 0:
                # py3gpp's repetition sum fails when E is a multiple of L, so the
                # reference is summed here from its own position map
                self.notes.append("E a multiple of L: py3gpp recovery fails, sums formed from its map")
                labels = np.arange(ncb) + 1
                labels[kd:k - 2 * zc] = -1
                f = _rateMatch(labels, e, k0_of(bg, rv, ncb, zc), ncb, qm).astype(int) - 1
                reference = np.zeros(n)
                np.add.at(reference, f, values.astype(float))
                reference[kd:k - 2 * zc] = np.inf
            else:
                reference = _rateRecover(values.astype(float), info, k0_of(bg, rv, ncb, zc), ncb, qm)
        h = self.run_model(bg, zc, qm, e, rv, ncb, filler, llr, scale)
        sums = np.array([self.model.job_new_sum(h, p) for p in range(ncb)], dtype=float)
        combined = np.array([self.model.job_combined(h, p) for p in range(ncb)])
        filler_mask = np.zeros(ncb, dtype=bool)
        filler_mask[kd:k - 2 * zc] = True
        ok = np.array_equal(sums[~filler_mask], reference[:ncb][~filler_mask])
        ok = ok and np.all(np.isinf(reference[:ncb][filler_mask])) and np.all(combined[filler_mask] == 31)
        ok = ok and np.array_equal(combined[~filler_mask], np.clip(reference[:ncb][~filler_mask], -31, 31))
        ok = ok and np.all(reference[ncb:] == 0)
        # APP bank: columns 0 and 1 zero, column c lane l from position (c-2) Zc + l
        load = np.array([[self.model.job_app_load(h, c, lane) for lane in range(zc)]
                         for c in range(NCOL[bg] + 2)])
        expected = np.zeros((NCOL[bg] + 2, zc), dtype=int)
        flat = np.zeros(n, dtype=int)
        flat[:ncb] = combined
        expected[2:] = flat.reshape(NCOL[bg], zc)
        ok = ok and np.array_equal(load, expected)
        self.model.job_close(h)
        self.expect(ok, f"recovery BG{bg} Zc {zc} Qm {qm} E {e} rv {rv} Ncb {ncb} F {filler}"
                        f"{' (public)' if public else ''}")

    def shifts(self):
        ok = True
        for bg in (1, 2):
            for s in range(8):
                matrix = _load_basegraph(s, bg).astype(int)
                edges = self.model.graph_edges(bg - 1)
                ok = ok and edges == int((matrix >= 0).sum())
                for edge in range(edges):
                    r = self.model.edge_row(bg - 1, edge)
                    c = self.model.edge_col(bg - 1, edge)
                    ok = ok and matrix[r, c] == self.model.shift(bg - 1, s, edge)
        self.expect(ok, "shift coefficients against py3gpp's base graphs")
        ok = all(self.model.zc_set(z) == lifting_set(z) for z in getZlist())
        self.expect(ok, "lifting-size sets")

    def timing(self):
        ok = True
        for bg, rows in ((0, 46), (1, 42)):
            for r in range(4, rows + 1):
                if self.model.timing_check(bg, r, 6) != 0:
                    ok = False
                    print(f"  timing table differs from the pipeline rules: bg {bg} R {r}")
        self.expect(ok, "P and T_TAIL tables against the pipeline rules")


def cross_check(model, rng):
    check = Checker(model)
    check.shifts()
    check.timing()

    # position maps over graphs, sizes, rv, Qm, E and limited buffers
    cases = []
    for bg in (1, 2):
        for zc in (2, 3, 7, 16, 30, 32, 64, 104, 384):
            k = KB[bg] * zc
            n = NCOL[bg] * zc
            for rv in range(4):
                qm = int(rng.choice([1, 2, 4, 6, 8]))
                filler = int(rng.integers(0, min(k - 2 * zc, 200)))
                ncb = n if rng.random() < 0.5 else int(rng.integers(k - 2 * zc + 1, n + 1))
                length = ncb - filler
                e = qm * int(rng.integers(1, max(2, min(3 * length, 32768) // qm)))
                cases.append((bg, zc, qm, e, rv, ncb, filler))
            # repetition with E an exact multiple of L
            if 2 * n <= 32768:
                cases.append((bg, zc, 2, 2 * n, 1, n, 0))
    for case in cases:
        check.position_map(*case)
    for case in cases:
        check.recovery(rng, *case)

    # the public recovery call, with geometry and fillers from nrDLSCHInfo
    for trblklen, rate in ((100, 0.5), (200, 0.3), (300, 0.8), (40, 0.4), (1000, 0.7)):
        info = nrDLSCHInfo(trblklen, rate)
        bg = int(info["BGN"])
        zc = int(info["Zc"])
        filler = int(info["F"])
        n = int(info["N"])
        for rv in range(4):
            qm = 2
            e = qm * int(rng.integers(n // 4, (3 * n) // (2 * qm)))
            if e > n - filler and e % (n - filler) == 0:
                e += qm
            check.recovery(rng, bg, zc, qm, e, rv, n, filler, public=(trblklen, rate))
    for note in sorted(set(check.notes)):
        print("note:", note)
    return check


# -----------------------------------------------------------------------------
# Test vectors for the top-level testbench
# -----------------------------------------------------------------------------
# name, bg, zc, qm, e, rv, ncb (0 = N), filler, crc, scale, Es/N0 dB, seed
VECTORS = [
    ("smoke_bg2",   2, 16, 2, 320,  0, 0,    0,  2, 16, 4.0, 11),
    ("smoke_bg1",   1, 16, 2, 720,  0, 0,    16, 2, 16, 3.5, 12),
    ("bg2_zc32",    2, 32, 4, 1000, 0, 0,    20, 3, 16, 4.0, 13),
    ("bg1_rep",     1, 32, 2, 2100, 2, 1504, 0,  1, 16, 2.5, 14),
    ("zc2",         2, 2,  2, 60,   0, 0,    0,  3, 16, 5.0, 15),
    ("bg2_rv3",     2, 8,  6, 198,  3, 0,    4,  2, 8,  4.0, 16),
    ("harq_rv0",    2, 24, 2, 300,  0, 0,    8,  2, 16, 0.0, 17),
    ("harq_rv2",    2, 24, 2, 300,  2, 0,    8,  2, 16, 0.0, 17),
    ("bg1_e4096",   1, 32, 8, 4096, 1, 0,    40, 2, 16, 2.0, 18),
    ("bg1_zc32",    1, 32, 2, 1400, 0, 0,    0,  1, 16, 3.0, 19),
]


def vector_words(spec, codewords):
    name, bg, zc, qm, e, rv, ncb, filler, crc, scale, snr, seed = spec
    rng = np.random.default_rng(seed)
    n = NCOL[bg] * zc
    ncb = ncb or n
    key = (bg, zc, filler, crc, seed)
    if key not in codewords:
        block = info_block(rng, bg, zc, filler, crc)
        codewords[key] = (block, encode(bg, zc, block))
    block, codeword = codewords[key]
    f = rate_match(codeword, bg, zc, e, rv, qm, ncb, block)
    noise = np.random.default_rng(seed * 1000 + rv)
    step = 16.0 / scale / 2.0
    llr = quantize(awgn_llr(noise, f, snr), step)
    kprime = KB[bg] * zc - filler
    header = [VECTOR_MAGIC, bg, zc, qm, e, rv, ncb, filler, crc, scale, kprime, 1, 8, 1, 0, 0]
    words = header + [int(v) & 0xFF for v in llr] + [int(b) for b in block[:kprime]]
    return words, llr, block[:kprime]


def write_vectors(check_only):
    codewords = {}
    status = 0
    for index, spec in enumerate(VECTORS):
        words, _, _ = vector_words(spec, codewords)
        path = os.path.join(HERE, f"vec_{index:02d}.hex")
        text = f"// {spec[0]}\n" + "\n".join(f"{w:08x}" for w in words) + "\n"
        if check_only:
            if not os.path.exists(path) or open(path).read() != text:
                print(f"FAIL {path} differs from the generator")
                status = 1
        else:
            with open(path, "w") as handle:
                handle.write(text)
    return status


def decode_vectors(model):
    """Decodes every vector with the model, as a sanity check of both."""
    codewords = {}
    rows = []
    model.load_offsets(0, sk_model.uniform_image(0))
    for spec in VECTORS:
        words, llr, info = vector_words(spec, codewords)
        name, bg, zc, qm, e, rv, ncb, filler, crc, scale = spec[:10]
        h = model.open_job(bg=bg, zc=zc, qm=qm, e=e, rv=rv, ncb=ncb or NCOL[bg] * zc,
                           filler=filler, crc_type=crc, llr_scale=scale, max_iter=8, et_enable=1)
        model.set_llr(h, llr)
        model.job_prepare(h)
        status = model.job_finish(h, 0, 0)
        bits = model.out_bits(h)
        errors = int(np.sum(bits != info))
        rows.append((name, status, model.job_iters(h), model.job_rows(h), errors))
        model.job_close(h)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="compare vectors, write nothing")
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()

    model = sk_model.Model()
    rng = np.random.default_rng(args.seed)
    check = cross_check(model, rng)
    status = write_vectors(args.check)
    print(f"{'vector':12s} {'status':>7s} {'iters':>5s} {'rows':>4s} {'bit errors':>10s}")
    for name, st, iters, rows, errors in decode_vectors(model):
        print(f"{name:12s} {st:#07x} {iters:5d} {rows:4d} {errors:10d}")
    print(f"{check.passed} passed, {check.failed + status} failed")
    return 1 if check.failed or status else 0


if __name__ == "__main__":
    sys.exit(main())
