#!/usr/bin/env python3
# =============================================================================
# accuracy.py : bit-true model against floating-point offset min-sum
# =============================================================================
#
# QPSK over AWGN, BG2 at a small lifting size, 8 iterations, a uniform offset
# table. Both decoders run the same layered schedule on the same noisy blocks.
# Prints BLER per Es/N0 point, the Es/N0 of 10% BLER for each, and the gap
# against the 0.3 dB target of the requirements.

import argparse
import os
import sys
import time

import numpy as np
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import _rateRecover

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import sk_model  # noqa: E402

BG = 2
BGI = 1
KB = 10
NCOL = 50
TARGET_BLER = 0.1
TARGET_GAP_DB = 0.3


# -----------------------------------------------------------------------------
# Codewords and channel
# -----------------------------------------------------------------------------
def codeword_pool(model, zc, count, rng):
    matrix = _load_basegraph(model.zc_set(zc), BG)
    parts = _gen_submat(matrix, KB, zc, BG)
    pool = []
    for _ in range(count):
        info = rng.integers(0, 2, KB * zc)
        pool.append((info, _encode(info.astype(float), *parts).astype(int)))
    return pool


def channel(rng, f_bits, es_n0_db):
    n0 = 10 ** (-es_n0_db / 10)
    amplitude = 1 / np.sqrt(2)
    y = amplitude * (1 - 2 * f_bits) + rng.normal(0, np.sqrt(n0 / 2), f_bits.shape)
    return 4 * amplitude * y / n0


# -----------------------------------------------------------------------------
# Floating-point layered offset min-sum, same row order and read order
# -----------------------------------------------------------------------------
class FloatDecoder:
    def __init__(self, model, zc, rows):
        self.zc = zc
        self.schedule = []
        lanes = np.arange(zc)
        set_index = model.zc_set(zc)
        for i in range(model.graph_rows(BGI)):
            row = model.row_order(BGI, i)
            if row >= rows:
                continue
            edges = []
            for position in range(model.row_deg(BGI, row)):
                edge = model.read_edge(BGI, row, position)
                column = model.edge_col(BGI, edge)
                shift = model.shift(BGI, set_index, edge) % zc
                edges.append((edge, column, (lanes + shift) % zc))
            self.schedule.append(edges)

    def decode(self, channel_columns, iterations, offset):
        app = channel_columns.copy()
        batch = app.shape[0]
        c2v = {}
        for _ in range(iterations):
            for edges in self.schedule:
                v2c = np.stack([app[:, column, lanes] - c2v.get(edge, 0.0)
                                for edge, column, lanes in edges])
                magnitude = np.abs(v2c)
                negative = v2c < 0
                index = np.argmin(magnitude, axis=0)
                min1 = np.take_along_axis(magnitude, index[None], axis=0)[0]
                masked = magnitude.copy()
                np.put_along_axis(masked, index[None], np.inf, axis=0)
                min2 = masked.min(axis=0)
                parity = np.logical_xor.reduce(negative, axis=0)
                for k, (edge, column, lanes) in enumerate(edges):
                    chosen = np.where(index == k, min2, min1)
                    value = np.maximum(chosen - offset, 0.0)
                    value = np.where(parity ^ negative[k], -value, value)
                    c2v[edge] = value
                    app[:, column, lanes] = v2c[k] + value
        return (app[:, :KB, :] < 0).reshape(batch, KB * self.zc).astype(np.uint8)


# -----------------------------------------------------------------------------
# Measurement
# -----------------------------------------------------------------------------
def run_point(model, decoder, pool, args, es_n0_db, rng):
    zc = args.zc
    n = NCOL * zc
    e = args.e
    f_all = np.empty((args.blocks, e), dtype=int)
    infos = np.empty((args.blocks, KB * zc), dtype=np.uint8)
    for b in range(args.blocks):
        info, codeword = pool[b % len(pool)]
        f_all[b] = nrRateMatchLDPC(codeword[2 * zc:].reshape(-1, 1), e, 0, "QPSK", 1)
        infos[b] = info
    llr = channel(rng, f_all, es_n0_db)

    # bit-true: 8-bit LLRs on the stream, scale 1.0, fixed iteration count
    quantized = np.clip(np.round(llr / args.step), -127, 127).astype(np.int8)
    fixed_errors = 0
    for b in range(args.blocks):
        h = model.open_job(bg=BG, zc=zc, qm=2, e=e, rv=0, max_iter=args.iters, min_iter=args.iters,
                           et_enable=0, sb_addr=0x100000)
        model.set_llr(h, quantized[b])
        model.job_prepare(h)
        model.job_finish(h, 0, 0)
        if np.any(model.out_bits(h) != infos[b]):
            fixed_errors += 1
        model.job_close(h)

    # floating point: the same LLRs, unquantized, through py3gpp's rate recovery
    info_map = {"K": KB * zc, "Zc": zc, "F": 0, "N": n}
    columns = np.zeros((args.blocks, NCOL + 2, zc))
    for b in range(args.blocks):
        recovered = _rateRecover(llr[b], info_map, 0, n, 2)
        columns[b, 2:, :] = recovered.reshape(NCOL, zc)
    bits = decoder.decode(columns, args.iters, args.offset * args.step)
    float_errors = int(np.sum(np.any(bits != infos, axis=1)))
    return fixed_errors / args.blocks, float_errors / args.blocks


def crossing(points, values):
    """Es/N0 at which BLER falls through the target, interpolated in log BLER."""
    for i in range(len(points) - 1):
        a, b = values[i], values[i + 1]
        if a >= TARGET_BLER > b:
            la = np.log10(max(a, 1e-6))
            lb = np.log10(max(b, 1e-6))
            return points[i] + (np.log10(TARGET_BLER) - la) / (lb - la) * (points[i + 1] - points[i])
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--zc", type=int, default=16)
    parser.add_argument("--e", type=int, default=320, help="rate-matched length (code rate K/E)")
    parser.add_argument("--iters", type=int, default=8)
    parser.add_argument("--blocks", type=int, default=2000)
    parser.add_argument("--offset", type=int, default=1, help="uniform table entry")
    parser.add_argument("--step", type=float, default=0.5, help="LLR units of one 8-bit LLR step")
    parser.add_argument("--start", type=float, default=1.0, help="first Es/N0 in dB")
    parser.add_argument("--stop", type=float, default=3.5, help="last Es/N0 in dB")
    parser.add_argument("--spacing", type=float, default=0.25)
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()

    model = sk_model.Model(lanes=384, zc_max=384, e_max=32768)
    model.load_offsets(0, sk_model.uniform_image(args.offset))
    rng = np.random.default_rng(args.seed)
    pool = codeword_pool(model, args.zc, 256, rng)

    probe = model.open_job(bg=BG, zc=args.zc, qm=2, e=args.e, rv=0, max_iter=1)
    model.set_llr(probe, np.zeros(args.e, dtype=np.int8))
    model.job_prepare(probe)
    rows = model.job_rows(probe)
    model.job_close(probe)
    decoder = FloatDecoder(model, args.zc, rows)

    print(f"BG2 Zc {args.zc} K {KB * args.zc} E {args.e} QPSK, {args.iters} iterations, R {rows}, "
          f"uniform offset {args.offset} ({args.offset * args.step} in LLR), "
          f"LLR step {args.step}, {args.blocks} codeblocks per point")
    print(f"{'Es/N0 dB':>9s} {'BLER bit-true':>14s} {'BLER float':>11s}")
    points = list(np.arange(args.start, args.stop + 1e-9, args.spacing))
    fixed, floating = [], []
    started = time.time()
    for snr in points:
        a, b = run_point(model, decoder, pool, args, snr, np.random.default_rng(
            args.seed + int(round(snr * 100))))
        fixed.append(a)
        floating.append(b)
        print(f"{snr:9.2f} {a:14.4f} {b:11.4f}", flush=True)
    snr_fixed = crossing(points, fixed)
    snr_float = crossing(points, floating)
    print(f"run time {time.time() - started:.0f} s")
    if snr_fixed is None or snr_float is None:
        print("10% BLER not bracketed by the Es/N0 range; widen --start/--stop")
        return 1
    gap = snr_fixed - snr_float
    print(f"Es/N0 at 10% BLER: bit-true {snr_fixed:.2f} dB, floating point {snr_float:.2f} dB")
    print(f"gap {gap:.2f} dB, target at most {TARGET_GAP_DB} dB: "
          f"{'met' if gap <= TARGET_GAP_DB else 'missed'}")
    return 0 if gap <= TARGET_GAP_DB else 1


if __name__ == "__main__":
    sys.exit(main())
