#!/usr/bin/env python3
# =============================================================================
# accuracy.py : bit-true against floating-point weighted offset min-sum
# =============================================================================

import argparse
import os
import re
import sys
import time

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import _rateRecover

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))
import sk_model  # noqa: E402

# -----------------------------------------------------------------------------
# Code and measurement constants
# -----------------------------------------------------------------------------
BG = 2
BG_INDEX = 1
KB = 10
NCOL_CW = 50
NCOL = 52
QM = 2
ROWS_MIN = 4
ITER_TABLE = 20
TARGET_BLER = 0.1
TARGET_GAP_DB = 0.3
WEIGHT_ONE = 8
ROWS_MAX = 46
EDGES_MAX = 316
NUM_ZC = 51

# Fillers are known zeros. A large finite LLR stands in for the infinity of
# py3gpp rate recovery, so a row with two fillers cannot form inf - inf.
FILLER_LLR = 1.0e6
SCHED_PKG = os.path.join(REPO, "rtl", "gen", "sk_sched_pkg.sv")


class MeasurementError(Exception):
    pass


# -----------------------------------------------------------------------------
# Schedule tables from the generated package
# -----------------------------------------------------------------------------
def package_table(text, name, shape):
    """Decimal literals of one packed constant, reshaped highest index last."""
    match = re.search(r"\b" + name + r"\s*=\s*\{(.*?)(?=\blocalparam\b|\bendpackage\b)", text,
                      re.S)
    if not match:
        raise MeasurementError(f"{name} not found in {SCHED_PKG}")
    values = [int(v) for v in re.findall(r"\d+'d(\d+)", match.group(1))]
    if len(values) != int(np.prod(shape)):
        raise MeasurementError(f"{name} holds {len(values)} entries, expected {np.prod(shape)}")
    return np.array(values[::-1]).reshape(shape)


class Graph:
    """BG2 rows in schedule order, each with its edges in read order."""

    def __init__(self, zc):
        with open(SCHED_PKG) as handle:
            text = handle.read()
        row_order = package_table(text, "ROW_ORDER", (2, ROWS_MAX))[BG_INDEX]
        slot_row = package_table(text, "SLOT_ROW", (2, EDGES_MAX))[BG_INDEX]
        slot_col = package_table(text, "SLOT_COL", (2, EDGES_MAX))[BG_INDEX]
        slot_edge = package_table(text, "SLOT_EDGE", (2, EDGES_MAX))[BG_INDEX]
        zc_list = package_table(text, "ZC_LIST", (NUM_ZC,))
        zc_set = package_table(text, "ZC_SET", (NUM_ZC,))

        # lifting-size set and shifts from py3gpp's copy of TS 38.212
        sets = [index for index, sizes in enumerate(getZarray()) if zc in sizes]
        if len(sets) != 1 or zc not in zc_list:
            raise MeasurementError(f"Zc {zc} is not a lifting size")
        self.set_index = sets[0]
        if zc_set[list(zc_list).index(zc)] != self.set_index:
            raise MeasurementError(f"set of Zc {zc} differs between package and py3gpp")
        self.base = _load_basegraph(self.set_index, BG)
        rows, cols = np.nonzero(self.base >= 0)
        self.edge_row = rows
        self.edge_col = cols
        self.edge_shift = self.base[rows, cols].astype(int) % zc
        self.edges = len(rows)
        self.rows = self.base.shape[0]
        self.zc = zc

        # rows in ROW_ORDER, edges in slot order within each row
        slots = slot_edge[:self.edges]
        if sorted(slots) != list(range(self.edges)):
            raise MeasurementError("SLOT_EDGE is not a permutation of the BG2 edges")
        if np.any(self.edge_col[slots] != slot_col[:self.edges]) or \
                np.any(self.edge_row[slots] != slot_row[:self.edges]):
            raise MeasurementError("schedule slots disagree with the BG2 base graph")
        self.order = [int(r) for r in row_order[:self.rows]]
        self.read_edges = {}
        for row in self.order:
            self.read_edges[row] = [int(e) for e in slots if self.edge_row[e] == row]
        walked = [e for row in self.order for e in self.read_edges[row]]
        if walked != list(slots):
            raise MeasurementError("ROW_ORDER disagrees with the slot order")

    def syndrome_ok(self, codeword):
        """Parity check of a full codeword (columns 0 to 51) on the lifted graph."""
        zc = self.zc
        lanes = np.arange(zc)
        for row in range(self.rows):
            check = np.zeros(zc, dtype=int)
            for e in np.nonzero(self.edge_row == row)[0]:
                check ^= codeword[self.edge_col[e] * zc + (lanes + self.edge_shift[e]) % zc]
            if np.any(check):
                return False
        return True


# -----------------------------------------------------------------------------
# Codeblocks, rate matching and channel
# -----------------------------------------------------------------------------
class Blocks:
    """Codeblocks and unit-variance noise."""

    # Every point decodes the same codeblocks and noise draws, scaled to its
    # SNR, so both models see identical channels and the curves fall smoothly
    # through the 10% crossing.
    def __init__(self, graph, args, rng):
        zc = graph.zc
        k = KB * zc
        kprime = k - args.filler
        parts = _gen_submat(graph.base, KB, zc, BG)
        self.info = rng.integers(0, 2, (args.blocks, kprime)).astype(np.uint8)
        self.stream = np.empty((args.blocks, args.e), dtype=np.uint8)
        for b in range(args.blocks):
            message = np.zeros(k)
            message[:kprime] = self.info[b]
            codeword = _encode(message, *parts).astype(int)
            if b < 8 and not graph.syndrome_ok(codeword):
                raise MeasurementError("py3gpp codeword fails the parity checks")
            codeword[kprime:k] = -1
            punctured = codeword[2 * zc:].reshape(-1, 1)
            self.stream[b] = nrRateMatchLDPC(punctured, args.e, 0, "QPSK", 1)
        self.noise = rng.standard_normal((args.blocks, args.e))

    def llr(self, es_n0_db):
        """Channel LLRs of the stream for QPSK at unit symbol energy."""
        n0 = 10.0 ** (-es_n0_db / 10.0)
        amplitude = np.sqrt(0.5)
        received = amplitude * (1.0 - 2.0 * self.stream) + np.sqrt(n0 / 2.0) * self.noise
        return 4.0 * amplitude * received / n0


def active_rows(zc, filler, e):
    """Active row count R of a first transmission with rv 0 and Ncb = N."""
    ncb = NCOL_CW * zc
    filler_first = KB * zc - filler - 2 * zc
    if e >= ncb - filler:
        top = ncb - 1
    elif e <= filler_first:
        top = e - 1
    else:
        top = e - 1 + filler
    return max(ROWS_MIN, top // zc + 2 - KB + 1)


# -----------------------------------------------------------------------------
# Floating-point layered weighted offset min-sum
# -----------------------------------------------------------------------------
class FloatDecoder:
    """The update of the numerics specification without quantization or saturation.

    The selected minimum is scaled by weight, then offset is subtracted. With
    limits given it clamps magnitudes, rounds the weighted minimum half up,
    clamps the C2V magnitude and saturates APP writes as the fixed-point
    update does, which the consistency check uses.
    """

    def __init__(self, graph, rows, offset, weight=1.0, limits=None):
        zc = graph.zc
        lanes = np.arange(zc)
        self.offset = offset
        self.weight = weight
        self.limits = limits
        self.zc = zc
        self.edges = graph.edges
        self.layers = []
        for row in graph.order:
            if row >= rows:
                continue
            edges = np.array(graph.read_edges[row])
            cols = graph.edge_col[edges][:, None]
            gather = (lanes[None, :] + graph.edge_shift[edges][:, None]) % zc
            self.layers.append((edges, cols, gather))

    def decode(self, channel, iterations):
        """channel is (columns, lanes, blocks); returns hard decisions of columns 0 to KB-1."""
        app = channel.copy()
        c2v = np.zeros((self.edges,) + channel.shape[1:])
        for _ in range(iterations):
            for edges, cols, gather in self.layers:
                v2c = app[cols, gather] - c2v[edges]
                magnitude = np.abs(v2c)
                if self.limits:
                    magnitude = np.minimum(magnitude, self.limits[0])
                negative = v2c < 0
                index = np.argmin(magnitude, axis=0)
                smallest = np.partition(magnitude, 1, axis=0)
                parity = np.logical_xor.reduce(negative, axis=0)
                position = np.arange(len(edges))[:, None, None]
                chosen = np.where(position == index[None], smallest[1][None], smallest[0][None])
                if self.limits:
                    weighted = np.floor(self.weight * chosen + 0.5)
                    value = np.clip(weighted - self.offset, 0.0, self.limits[0])
                else:
                    value = np.maximum(self.weight * chosen - self.offset, 0.0)
                value = np.where(negative ^ parity[None], -value, value)
                c2v[edges] = value
                if self.limits:
                    app[cols, gather] = np.clip(v2c + value, -self.limits[1], self.limits[1])
                else:
                    app[cols, gather] = v2c + value
        return app[:KB] < 0


def float_channel(graph, args, llr, filler_value=FILLER_LLR):
    """APP load of the floating-point decoder through py3gpp rate recovery."""
    zc = graph.zc
    n = NCOL_CW * zc
    info = {"K": KB * zc, "Zc": zc, "F": args.filler, "N": n}
    channel = np.zeros((NCOL, zc, llr.shape[0]))
    for b in range(llr.shape[0]):
        recovered = _rateRecover(llr[b], info, 0, n, QM)
        recovered[np.isinf(recovered)] = filler_value
        channel[2:, :, b] = recovered.reshape(NCOL_CW, zc)
    return channel


def float_bits(graph, decoder, args, channel):
    hard = decoder.decode(channel, args.iters)
    kprime = KB * graph.zc - args.filler
    return hard.reshape(KB * graph.zc, -1)[:kprime].T


def block_errors(bits, blocks):
    return int(np.count_nonzero(np.any(bits != blocks.info[:len(bits)], axis=1)))


def stream_llr(llr, args):
    return np.clip(np.rint(llr / args.input_step), -127, 127).astype(np.int8)


# -----------------------------------------------------------------------------
# Bit-true model
# -----------------------------------------------------------------------------
def fixed_bits(model, graph, args, stream, rows):
    kprime = KB * graph.zc - args.filler
    beats = (kprime + 63) // 64
    result = np.empty((len(stream), kprime), dtype=np.uint8)
    for b in range(len(stream)):
        handle = model.open_job(bg=BG, zc=graph.zc, qm=QM, e=args.e, rv=0, filler=args.filler,
                                llr_scale=args.llr_scale, new_data=1, et_enable=0, min_iter=1,
                                max_iter=args.iters, ofs_bank=0)
        if handle < 0:
            raise MeasurementError(model.error().decode())
        model.set_llr(handle, stream[b])
        model.job_prepare(handle)
        status = model.job_finish(handle, 0, 0)
        if (status & 15) != sk_model.DECODED or model.job_iters(handle) != args.iters \
                or model.job_rows(handle) != rows or model.job_out_bits(handle) != kprime:
            raise MeasurementError(f"bit-true job ended with status {status:#x}, "
                                   f"{model.job_iters(handle)} iterations, "
                                   f"R {model.job_rows(handle)}")
        words = np.array([model.job_out_beat(handle, i) for i in range(beats)], dtype="<u8")
        result[b] = np.unpackbits(words.view(np.uint8), bitorder="little")[:kprime]
        model.job_close(handle)
    return result


def integer_mismatches(graph, args, stream, seen, decoder):
    """Codeblocks where the integer form of the floating-point decoder differs from the model."""
    values = np.clip((stream.astype(int) * args.llr_scale + 8) >> 4, -31, 31).astype(float)
    channel = float_channel(graph, args, values, filler_value=31.0)
    expected = float_bits(graph, decoder, args, channel)
    return int(np.count_nonzero(np.any(expected != seen, axis=1)))


# -----------------------------------------------------------------------------
# Sweep and 10% BLER crossing
# -----------------------------------------------------------------------------
def crossing(points, bler, blocks):
    """First fall through the target, interpolated linearly in log BLER."""
    for i in range(len(points) - 1):
        high, low = bler[i], bler[i + 1]
        if high >= TARGET_BLER > low:
            log_high = np.log10(high)
            log_low = np.log10(max(low, 0.5 / blocks))
            fraction = (log_high - np.log10(TARGET_BLER)) / (log_high - log_low)
            return points[i] + fraction * (points[i + 1] - points[i])
    return None


def parse_args():
    parser = argparse.ArgumentParser(
        description="Es/N0 of 10% BLER of the bit-true model and of floating-point weighted offset "
                    "min-sum, BG2 QPSK over AWGN, for a uniform offset table and a uniform weight "
                    "table")
    parser.add_argument("--quick", action="store_true", help="smoke run, 200 codeblocks a point")
    parser.add_argument("--zc", type=int, default=16)
    parser.add_argument("--filler", type=int, default=8, help="filler bits F")
    parser.add_argument("--e", type=int, default=256, help="rate-matched length E")
    parser.add_argument("--iters", type=int, default=8)
    parser.add_argument("--offset", type=int, default=1,
                        help="offset of the uniform offset table (format 0)")
    parser.add_argument("--weight", type=int, default=6,
                        help="weight in eighths of the uniform weight table (format 1)")
    parser.add_argument("--weight-offset", type=int, default=0,
                        help="offset beside the weight in the uniform weight table")
    parser.add_argument("--input-step", type=float, default=0.125,
                        help="LLR units of one step of the 8-bit stream LLR")
    parser.add_argument("--llr-scale", type=int, default=4, help="descriptor llr_scale, 16 = 1.0")
    parser.add_argument("--blocks", type=int, default=2000, help="codeblocks per point")
    parser.add_argument("--start", type=float, default=1.5, help="first Es/N0 in dB")
    parser.add_argument("--step", type=float, default=0.1, help="Es/N0 step in dB")
    parser.add_argument("--limit", type=float, default=8.0, help="highest Es/N0 in dB")
    parser.add_argument("--seed", type=int, default=20261)
    parser.add_argument("--build-dir", default=os.path.join(REPO, "build", "accuracy"))
    args = parser.parse_args()
    if args.quick:
        args.blocks = 200
        args.step = 0.25
    if not 0 <= args.offset <= 15 or not 0 <= args.weight_offset <= 15 or \
            not 0 <= args.weight <= 15:
        parser.error("offsets run from 0 to 15 and weights from 0 to 15 eighths")
    return args


def load_table(model, image, image_format, entry):
    """Load a uniform table into bank 0 and read every entry back."""
    if model.load_offsets(0, image, image_format) != 1:
        raise MeasurementError(f"uniform format-{image_format} table did not load")
    if model.ofs_format(0) != image_format:
        raise MeasurementError(f"bank 0 reports format {model.ofs_format(0)}, "
                               f"loaded {image_format}")
    for k in range(1, ITER_TABLE + 2):
        for edge in range(model.graph_edges(BG_INDEX)):
            if model.ofs_get(0, BG_INDEX, k, edge) != entry:
                raise MeasurementError(f"entry of iteration {k}, edge {edge} is "
                                       f"{model.ofs_get(0, BG_INDEX, k, edge):#04x}, "
                                       f"expected {entry:#04x}")


def measure_point(model, graph, blocks, args, rows, weight, offset):
    """Sweep one table; returns the Es/N0 of 10% BLER of both models."""
    channel_step = args.input_step * 16 / args.llr_scale
    kprime = KB * args.zc - args.filler
    to_eb_n0 = -10 * np.log10(QM * kprime / args.e)
    decoder = FloatDecoder(graph, rows, offset * channel_step, weight / WEIGHT_ONE)
    integer = FloatDecoder(graph, rows, float(offset), weight / WEIGHT_ONE, limits=(31.0, 127.0))
    mismatches = 0

    print(f"{'Es/N0 dB':>9s}  {'Eb/N0 dB':>9s}  {'BLER bit-true':>13s}  {'BLER float':>10s}  "
          f"{'integer form differs':>20s}")
    points, fixed, floating = [], [], []
    snr = args.start
    started = time.time()
    while snr <= args.limit + 1e-9:
        llr = blocks.llr(snr)
        stream = stream_llr(llr, args)
        seen = fixed_bits(model, graph, args, stream, rows)
        fixed.append(block_errors(seen, blocks) / args.blocks)
        differ = integer_mismatches(graph, args, stream, seen, integer)
        mismatches += differ
        channel = float_channel(graph, args, llr)
        bits = float_bits(graph, decoder, args, channel)
        floating.append(block_errors(bits, blocks) / args.blocks)
        points.append(snr)
        print(f"{snr:9.2f}  {snr + to_eb_n0:9.2f}  {fixed[-1]:13.4f}  {floating[-1]:10.4f}  "
              f"{differ:20d}", flush=True)
        if len(points) == 1 and min(fixed[0], floating[0]) < TARGET_BLER:
            raise MeasurementError(f"BLER already below 10% at {snr} dB; lower --start")
        if max(fixed[-1], floating[-1]) < TARGET_BLER / 4 and \
                crossing(points, fixed, args.blocks) is not None and \
                crossing(points, floating, args.blocks) is not None:
            break
        snr = round(snr + args.step, 6)
    elapsed = time.time() - started

    snr_fixed = crossing(points, fixed, args.blocks)
    snr_float = crossing(points, floating, args.blocks)
    if snr_fixed is None or snr_float is None:
        raise MeasurementError(f"10% BLER not reached by {args.limit} dB")
    gap = snr_fixed - snr_float
    print()
    print(f"{'At 10% BLER':<16s}  {'Es/N0 dB':>9s}  {'Eb/N0 dB':>9s}")
    print(f"{'floating point':<16s}  {snr_float:9.2f}  {snr_float + to_eb_n0:9.2f}")
    print(f"{'bit-true':<16s}  {snr_fixed:9.2f}  {snr_fixed + to_eb_n0:9.2f}")
    print(f"{'gap':<16s}  {gap:9.2f}")
    print(f"\n{len(points)} points in {elapsed:.0f} s. The integer form of the floating-point "
          f"decoder differed from the bit-true model on {mismatches} of "
          f"{len(points) * args.blocks} codeblocks.\n")
    return gap


def measure(args):
    model = sk_model.Model(build_dir=args.build_dir)
    graph = Graph(args.zc)
    if model.zc_set(args.zc) != graph.set_index:
        raise MeasurementError("bit-true model and py3gpp disagree on the lifting-size set")
    rows = active_rows(args.zc, args.filler, args.e)
    channel_step = args.input_step * 16 / args.llr_scale
    blocks = Blocks(graph, args, np.random.default_rng(args.seed))
    kprime = KB * args.zc - args.filler
    rate = kprime / args.e
    code = sk_model.weight_code(args.weight)

    print(f"BG2 Zc {args.zc}: K {KB * args.zc}, K' {kprime} (F {args.filler}), E {args.e}, "
          f"code rate {rate:.3f}, R {rows}, QPSK over AWGN, rv 0, new data")
    print(f"{args.iters} iterations, early termination off, {args.blocks} codeblocks a point, "
          f"seed {args.seed}, the same codeblocks and noise for both tables")
    print(f"Stream LLR step {args.input_step:g}, llr_scale {args.llr_scale} "
          f"({args.llr_scale / 16:g}), channel LSB {channel_step:g} LLR, "
          f"channel range +-{31 * channel_step:g} LLR")
    print()

    # Uniform offset table
    print(f"Point 1: uniform offset {args.offset} ({args.offset * channel_step:g} LLR), "
          f"format 0, weight 1.0, against floating-point offset min-sum")
    load_table(model, sk_model.uniform_image(args.offset), 0, args.offset)
    gap_offset = measure_point(model, graph, blocks, args, rows, WEIGHT_ONE, args.offset)

    # Uniform weight table
    print(f"Point 2: uniform weight {args.weight}/8 = {args.weight / WEIGHT_ONE:g} (code {code}) "
          f"and offset {args.weight_offset} ({args.weight_offset * channel_step:g} LLR), "
          f"format 1, against floating-point weighted min-sum with the same weight and offset")
    print("The default weight 0.75 is the scaling usual for normalized min-sum, which corrects "
          "min-sum's overestimate of the check-node magnitude, and 3/4 is exact in eighths. "
          "The default offset 0 leaves the weight alone in the update.")
    load_table(model, sk_model.uniform_entry_image(args.weight_offset, args.weight), 1,
               (code << 4) | args.weight_offset)
    gap_weight = measure_point(model, graph, blocks, args, rows, args.weight, args.weight_offset)

    # Both points, worst last
    worst = max(gap_offset, gap_weight)
    print(f"{'Table':<36s}  {'gap dB':>7s}  {'target':>7s}  {'verdict':>7s}")
    for name, gap in ((f"uniform offset {args.offset}", gap_offset),
                      (f"uniform weight {args.weight}/8, offset {args.weight_offset}",
                       gap_weight)):
        verdict = "met" if gap <= TARGET_GAP_DB else "missed"
        print(f"{name:<36s}  {gap:7.2f}  {TARGET_GAP_DB:7.2f}  {verdict:>7s}")
    print()
    print("Worst of the two points:")
    print(f"{'gap':<16s}  {worst:9.2f}")


def main():
    args = parse_args()
    try:
        measure(args)
    except (MeasurementError, OSError, RuntimeError) as error:
        print(f"accuracy measurement could not run: {error}", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
