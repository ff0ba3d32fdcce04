#!/usr/bin/env python3
# =============================================================================
# accuracy.py : bit-true against floating-point weighted offset min-sum
# =============================================================================

import argparse
import multiprocessing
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

# BG2 redundancy-version starts, in units of Ncb / (50 Zc) lifting sizes
RV_START = (0, 13, 25, 43)
HARQ_RVS = (0, 2)
SB_ADDR = 0x10000
LEVELS_MAX = 31

# Recommended 4-bit levels L1..L7, roughly geometric, best of the tables measured here
SB_LEVELS = (1, 2, 3, 6, 10, 17, 31)

# Sums kept per early-termination mode and SNR point
TERM_ERRORS, TERM_CYCLES, TERM_ITERS, TERM_INSIDE, TERM_EARLY, TERM_DIFFER = range(6)
TERM_FIELDS = 6
TERM_ENTRIES = ("sk_model_job_et_layer", "sk_model_job_stop_pos", "sk_model_job_cycles",
                "sk_model_sched_w", "sk_model_period", "sk_model_t_start")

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
def start_position(zc, rv):
    """k0 of a redundancy version for BG2 with Ncb = N."""
    ncb = NCOL_CW * zc
    return RV_START[rv] * ncb // (NCOL_CW * zc) * zc


class Blocks:
    """Codeblocks, and a rate-matched stream and unit-variance noise for each transmission."""

    # Every point decodes the same codeblocks and noise draws, scaled to its
    # SNR, so all models see identical channels and the curves fall smoothly
    # through the 10% crossing.
    def __init__(self, graph, args, rng, rvs=(0,)):
        zc = graph.zc
        k = KB * zc
        kprime = k - args.filler
        parts = _gen_submat(graph.base, KB, zc, BG)
        self.rvs = tuple(rvs)
        self.starts = tuple(start_position(zc, rv) for rv in rvs)
        self.info = rng.integers(0, 2, (args.blocks, kprime)).astype(np.uint8)
        self.stream = np.empty((len(rvs), args.blocks, args.e), dtype=np.uint8)
        for b in range(args.blocks):
            message = np.zeros(k)
            message[:kprime] = self.info[b]
            codeword = _encode(message, *parts).astype(int)
            if b < 8 and not graph.syndrome_ok(codeword):
                raise MeasurementError("py3gpp codeword fails the parity checks")
            codeword[kprime:k] = -1
            punctured = codeword[2 * zc:].reshape(-1, 1)
            for t, rv in enumerate(rvs):
                self.stream[t, b] = nrRateMatchLDPC(punctured, args.e, rv, "QPSK", 1)
        self.noise = rng.standard_normal((len(rvs), args.blocks, args.e))

    def llr(self, es_n0_db, first, last):
        """Channel LLRs of codeblocks first to last - 1, QPSK at unit symbol energy."""
        n0 = 10.0 ** (-es_n0_db / 10.0)
        amplitude = np.sqrt(0.5)
        stream = self.stream[:, first:last]
        noise = self.noise[:, first:last]
        received = amplitude * (1.0 - 2.0 * stream) + np.sqrt(n0 / 2.0) * noise
        return 4.0 * amplitude * received / n0


def active_rows(graph, filler, e, starts):
    """Active row count R after transmissions from the given starts, with Ncb = N."""
    zc = graph.zc
    ncb = NCOL_CW * zc
    filler_first = KB * zc - filler - 2 * zc
    positions = np.arange(ncb)
    top = -1
    for start in starts:
        walk = np.roll(positions, -start)
        walk = walk[(walk < filler_first) | (walk >= filler_first + filler)]
        walk = np.tile(walk, -(-e // len(walk)))[:e]
        top = max(top, int(walk.max()))
    return min(graph.rows, max(ROWS_MIN, top // zc + 2 - KB + 1))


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


def recovered(graph, args, values, start):
    """Circular-buffer sums of one transmission by py3gpp rate recovery, fillers inf."""
    zc = graph.zc
    n = NCOL_CW * zc
    info = {"K": KB * zc, "Zc": zc, "F": args.filler, "N": n}
    return np.array([_rateRecover(v, info, start, n, QM) for v in values])


def app_channel(graph, positions):
    """APP load (columns, lanes, blocks) from circular-buffer values (blocks, positions)."""
    channel = np.zeros((NCOL, graph.zc, len(positions)))
    channel[2:] = positions.T.reshape(NCOL_CW, graph.zc, -1)
    return channel


def float_channel(graph, args, llr, starts):
    """APP load of the floating-point decoder, the transmissions summed unquantized."""
    total = sum(recovered(graph, args, values, start) for values, start in zip(llr, starts))
    total[np.isinf(total)] = FILLER_LLR
    return app_channel(graph, total)


def stored_value(values, levels):
    """Value of the 4-bit code of each value: the nearest level, ties away from zero."""
    table = np.array((0,) + tuple(levels))
    thresholds = (table[:-1] + table[1:] + 1) // 2
    index = np.count_nonzero(np.abs(values)[..., None] >= thresholds, axis=-1)
    return np.where(values < 0, -table[index], table[index])


def integer_channel(graph, args, stream, starts, levels):
    """APP load of the integer form, each transmission combined with the stored form of the last."""
    old = 0
    for t, start in enumerate(starts):
        values = np.clip((stream[t].astype(int) * args.llr_scale + 8) >> 4, -31, 31)
        new = recovered(graph, args, values, start)
        filler = np.isinf(new)
        combined = np.clip(old + np.where(filler, 0.0, new), -31, 31)
        combined[filler] = 31
        old = combined if levels is None else stored_value(combined, levels)
    return app_channel(graph, combined)


def float_bits(graph, decoder, args, channel):
    hard = decoder.decode(channel, args.iters)
    kprime = KB * graph.zc - args.filler
    return hard.reshape(KB * graph.zc, -1)[:kprime].T


def block_errors(bits, info):
    return int(np.count_nonzero(np.any(bits != info, axis=1)))


def stream_llr(llr, args):
    return np.clip(np.rint(llr / args.input_step), -127, 127).astype(np.int8)


# -----------------------------------------------------------------------------
# Bit-true model
# -----------------------------------------------------------------------------
def fixed_bits(model, graph, args, stream, rvs, rows, levels):
    """Hard decisions after the last transmission of each codeblock, on one soft buffer.

    levels None keeps the buffer in the byte format. A transmission before the
    last is combined and its decode is not used, so it runs one iteration.
    """
    kprime = KB * graph.zc - args.filler
    beats = (kprime + 63) // 64
    buffer = {} if levels is None else {"sb_format": sk_model.SB_FORMAT_NIBBLE, "levels": levels}
    result = np.empty((stream.shape[1], kprime), dtype=np.uint8)
    for b in range(stream.shape[1]):
        for t, rv in enumerate(rvs):
            last = t == len(rvs) - 1
            handle = model.open_job(bg=BG, zc=graph.zc, qm=QM, e=args.e, rv=rv,
                                    filler=args.filler, llr_scale=args.llr_scale, sb_addr=SB_ADDR,
                                    new_data=int(t == 0), et_enable=0, min_iter=1,
                                    max_iter=args.iters if last else 1, ofs_bank=0, **buffer)
            if handle < 0:
                raise MeasurementError(model.error().decode())
            model.set_llr(handle, stream[t, b])
            status = model.job_prepare(handle)
            if last:
                status = model.job_finish(handle, 0, 0)
            rejected = status & ((1 << sk_model.FL_ZERO_OLD) | (1 << sk_model.FL_HDR_REJECT))
            if (status & 15) != sk_model.DECODED or rejected or \
                    (last and (model.job_iters(handle) != args.iters or
                               model.job_rows(handle) != rows or
                               model.job_out_bits(handle) != kprime)):
                raise MeasurementError(f"bit-true job of rv {rv} ended with status {status:#x}, "
                                       f"{model.job_iters(handle)} iterations, "
                                       f"R {model.job_rows(handle)}")
            if last:
                words = np.array([model.job_out_beat(handle, i) for i in range(beats)],
                                 dtype="<u8")
                result[b] = np.unpackbits(words.view(np.uint8), bitorder="little")[:kprime]
            model.job_close(handle)
    return result


def finish_time(model, rows, iters, stop_pos):
    """T(bg, R, k, b) = T_START + (k - 1) P(bg, R) + W(bg, R, b) + 1 from the published terms."""
    period = model.period(BG_INDEX, rows)
    last_write = model.sched_w(BG_INDEX, rows, stop_pos)
    if period <= 0 or last_write < 0:
        raise MeasurementError(f"no P or W for R {rows}, position {stop_pos}")
    return model.t_start() + (iters - 1) * period + last_write + 1


def terminated_bits(model, graph, args, stream, rv, rows, et_layer):
    """Hard decisions and statistics of one transmission per codeblock, decoded with early
    termination and min_iter 1.

    Returns the hard decisions and, per codeblock, T(bg, R, k, b), k, b and the
    EARLY_TERM flag. Every decode is checked against the rules of its mode.
    """
    kprime = KB * graph.zc - args.filler
    beats = (kprime + 63) // 64
    count = stream.shape[0]
    result = np.empty((count, kprime), dtype=np.uint8)
    stats = np.empty((count, 4), dtype=np.int64)
    for b in range(count):
        handle = model.open_job(bg=BG, zc=graph.zc, qm=QM, e=args.e, rv=rv, filler=args.filler,
                                llr_scale=args.llr_scale, sb_addr=SB_ADDR, new_data=1,
                                et_enable=1, min_iter=1, max_iter=args.iters, ofs_bank=0,
                                et_layer=et_layer)
        if handle < 0:
            raise MeasurementError(model.error().decode())
        model.set_llr(handle, stream[b])
        model.job_prepare(handle)
        status = model.job_finish(handle, 0, 0)
        iters = model.job_iters(handle)
        stop_pos = model.job_stop_pos(handle)
        cycles = model.job_cycles(handle)
        early = (status >> sk_model.FL_EARLY_TERM) & 1
        rejected = status & ((1 << sk_model.FL_ZERO_OLD) | (1 << sk_model.FL_HDR_REJECT))
        where = (f"et_layer {et_layer} job ended with status {status:#x}, k {iters}, "
                 f"b {stop_pos}, R {model.job_rows(handle)}, T {cycles}")
        if (status & 15) != sk_model.DECODED or rejected or model.job_rows(handle) != rows or \
                model.job_out_bits(handle) != kprime or not 1 <= iters <= args.iters or \
                not 0 <= stop_pos < rows:
            raise MeasurementError(where)
        if et_layer == 0 and stop_pos != rows - 1:
            raise MeasurementError(where + ": a stop inside an iteration without et_layer")
        if early != (iters < args.iters or stop_pos < rows - 1):
            raise MeasurementError(where + ": EARLY_TERM disagrees with k and b")

        # model finish cycle against the published formula
        published = finish_time(model, rows, iters, stop_pos)
        if cycles != published or \
                (stop_pos == rows - 1 and
                 published != model.decode_time(BG_INDEX, rows, iters)):
            raise MeasurementError(where + f": published T(bg, R, k, b) is {published}")

        words = np.array([model.job_out_beat(handle, i) for i in range(beats)], dtype="<u8")
        result[b] = np.unpackbits(words.view(np.uint8), bitorder="little")[:kprime]
        stats[b] = (cycles, iters, stop_pos, early)
        model.job_close(handle)
    return result, stats


# -----------------------------------------------------------------------------
# Points and worker processes
# -----------------------------------------------------------------------------
class Point:
    """One table and transmission sequence: a floating-point curve and bit-true curves.

    Each entry of buffers is None for the byte format or a 4-bit level table.
    Each entry of terminations is an et_layer value, with which the codeblocks
    are also decoded with early termination beside the curves.
    """

    def __init__(self, rvs, table_format, offset, weight, buffers, names, terminations=()):
        self.rvs = tuple(rvs)
        self.table_format = table_format
        self.offset = offset
        self.weight = weight
        self.buffers = list(buffers)
        self.names = list(names) + ["float"]
        self.terminations = tuple(terminations)
        if self.terminations and len(self.rvs) != 1:
            raise MeasurementError("early termination is measured on one transmission only")


_worker = {}


def start_worker(args, graph, blocks):
    _worker.clear()
    _worker.update(args=args, graph=graph, blocks=blocks, table=None, decoders={},
                   model=sk_model.Model(build_dir=args.build_dir))


def use_table(model, point):
    """Load the point's uniform table into bank 0 unless it is there."""
    key = (point.table_format, point.offset, point.weight)
    if _worker["table"] == key:
        return
    if point.table_format == 0:
        load_table(model, sk_model.uniform_image(point.offset), 0, point.offset)
    else:
        code = sk_model.weight_code(point.weight)
        load_table(model, sk_model.uniform_entry_image(point.offset, point.weight), 1,
                   (code << 4) | point.offset)
    _worker["table"] = key


def decoder(rows, offset, weight, limits=None):
    key = (rows, offset, weight, limits)
    if key not in _worker["decoders"]:
        _worker["decoders"][key] = FloatDecoder(_worker["graph"], rows, offset, weight, limits)
    return _worker["decoders"][key]


def run_chunk(task):
    """Block errors of every curve of a point, integer-form mismatches and the sums of each
    early-termination mode, for codeblocks first to last - 1."""
    point, snr, first, last = task
    args, graph, model = _worker["args"], _worker["graph"], _worker["model"]
    blocks = _worker["blocks"][point.rvs]
    use_table(model, point)
    rows = active_rows(graph, args.filler, args.e, blocks.starts)
    channel_step = args.input_step * 16 / args.llr_scale
    weight = point.weight / WEIGHT_ONE
    integer = decoder(rows, float(point.offset), weight, limits=(31.0, 127.0))
    info = blocks.info[first:last]
    llr = blocks.llr(snr, first, last)
    stream = stream_llr(llr, args)

    errors, differ, plain = [], 0, None
    for levels in point.buffers:
        seen = fixed_bits(model, graph, args, stream, blocks.rvs, rows, levels)
        plain = seen if plain is None else plain
        errors.append(block_errors(seen, info))
        expected = float_bits(graph, integer, args,
                              integer_channel(graph, args, stream, blocks.starts, levels))
        differ += int(np.count_nonzero(np.any(expected != seen, axis=1)))
    bits = float_bits(graph, decoder(rows, point.offset * channel_step, weight), args,
                      float_channel(graph, args, llr, blocks.starts))
    errors.append(block_errors(bits, info))

    # early termination: errors, sums of T and k, stops inside an iteration,
    # EARLY_TERM count, and codeblocks whose bits differ from the full decode
    sums = np.zeros((len(point.terminations), TERM_FIELDS), dtype=np.int64)
    for mode, et_layer in enumerate(point.terminations):
        seen, stats = terminated_bits(model, graph, args, stream[0], blocks.rvs[0], rows,
                                      et_layer)
        sums[mode] = (block_errors(seen, info), stats[:, 0].sum(), stats[:, 1].sum(),
                      np.count_nonzero(stats[:, 2] < rows - 1), stats[:, 3].sum(),
                      np.count_nonzero(np.any(seen != plain, axis=1)))
    return np.array(errors), differ, sums


class SerialPool:
    """The pool interface in this process, for --jobs 1."""

    def __init__(self, args, graph, blocks):
        start_worker(args, graph, blocks)

    def map(self, function, tasks):
        return [function(task) for task in tasks]

    def __enter__(self):
        return self

    def __exit__(self, *exc):
        return False


def make_pool(args, graph, blocks):
    # Workers are forked, so they share the codeblocks and noise instead of
    # receiving them pickled.
    if args.jobs == 1:
        return SerialPool(args, graph, blocks)
    return multiprocessing.get_context("fork").Pool(args.jobs, start_worker,
                                                     (args, graph, blocks))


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


def sweep(pool, point, args, start, start_option):
    """Raise Es/N0 until every curve has crossed 10% BLER; returns the crossings, the
    floating-point curve last, the SNR points and the early-termination sums of each."""
    kprime = KB * args.zc - args.filler
    to_eb_n0 = -10 * np.log10(QM * kprime / (len(point.rvs) * args.e))
    chunks = [c for c in np.array_split(np.arange(args.blocks), args.jobs) if len(c)]
    widths = [max(10, len("BLER " + name)) for name in point.names]
    modes = [f"et_layer {et_layer}" for et_layer in point.terminations]
    term_names = [f"{field} {mode}" for mode in modes for field in ("BLER", "cycles")]

    print(f"{'Es/N0 dB':>9s}  {'Eb/N0 dB':>9s}  " +
          "  ".join(f"{'BLER ' + name:>{w}s}" for name, w in zip(point.names, widths)) +
          f"  {'integer form differs':>20s}" + "".join(f"  {name:>17s}" for name in term_names))
    points, bler, term_sums = [], [[] for _ in point.names], []
    mismatches = 0
    snr = start
    started = time.time()
    while snr <= args.limit + 1e-9:
        results = pool.map(run_chunk, [(point, snr, int(c[0]), int(c[-1]) + 1) for c in chunks])
        errors = sum(r[0] for r in results)
        differ = sum(r[1] for r in results)
        sums = sum(r[2] for r in results)
        mismatches += differ
        for curve, count in zip(bler, errors):
            curve.append(count / args.blocks)
        points.append(snr)
        term_sums.append(sums)
        terms = "".join(f"  {row[TERM_ERRORS] / args.blocks:17.4f}"
                        f"  {row[TERM_CYCLES] / args.blocks:17.1f}" for row in sums)
        print(f"{snr:9.2f}  {snr + to_eb_n0:9.2f}  " +
              "  ".join(f"{curve[-1]:{w}.4f}" for curve, w in zip(bler, widths)) +
              f"  {differ:20d}" + terms, flush=True)
        if len(points) == 1 and min(curve[0] for curve in bler) < TARGET_BLER:
            raise MeasurementError(f"BLER already below 10% at {snr} dB; lower {start_option}")
        crossed = [crossing(points, curve, args.blocks) for curve in bler]
        if max(curve[-1] for curve in bler) < TARGET_BLER / 4 and None not in crossed:
            break
        snr = round(snr + args.step, 6)
    elapsed = time.time() - started

    crossed = [crossing(points, curve, args.blocks) for curve in bler]
    if None in crossed:
        raise MeasurementError(f"10% BLER not reached by {args.limit} dB")
    runs = len(points) * args.blocks * len(point.buffers)
    print(f"\n{len(points)} points in {elapsed:.0f} s. The integer form of the floating-point "
          f"decoder differed from the bit-true model on {mismatches} of {runs} codeblocks.\n")
    return crossed, to_eb_n0, points, np.array(term_sums)


def termination_summary(point, args, rows, points, term_sums, snr_fixed, model):
    """Mean decode cycles and iterations of each mode at the bit-true 10% BLER crossing."""
    full = model.decode_time(BG_INDEX, rows, args.iters)
    if full <= 0:
        raise MeasurementError(f"no T(bg, R, I) for R {rows}, {args.iters} iterations")
    if term_sums.shape != (len(points), len(point.terminations), TERM_FIELDS):
        raise MeasurementError(f"early-termination sums have shape {term_sums.shape}")
    totals = term_sums.sum(axis=0)
    runs = len(points) * args.blocks
    for et_layer, total in zip(point.terminations, totals):
        if total[TERM_EARLY] == 0:
            raise MeasurementError(f"no decode with et_layer {et_layer} ended early")
        if et_layer and total[TERM_INSIDE] == 0:
            raise MeasurementError("no decode with et_layer 1 stopped inside an iteration")

    print(f"Early termination at the bit-true 10% BLER point, Es/N0 {snr_fixed:.2f} dB, "
          f"interpolated. Without termination every decode takes T(bg, R, {args.iters}) = "
          f"{full} cycles.")
    print(f"{'Mode':<12s}  {'cycles':>8s}  {'iterations':>10s}  {'saved':>6s}")
    for mode, et_layer in enumerate(point.terminations):
        cycles = np.interp(snr_fixed, points, term_sums[:, mode, TERM_CYCLES] / args.blocks)
        iters = np.interp(snr_fixed, points, term_sums[:, mode, TERM_ITERS] / args.blocks)
        if not np.isfinite(cycles) or not 0 < cycles <= full:
            raise MeasurementError(f"mean decode cycles {cycles} of et_layer {et_layer}")
        print(f"{'et_layer ' + str(et_layer):<12s}  {cycles:8.1f}  {iters:10.2f}  "
              f"{100 * (1 - cycles / full):5.1f}%")
    print()
    print(f"Over the {len(points)} points, {runs} codeblocks in each mode:")
    print(f"{'Mode':<12s}  {'ended early':>11s}  {'inside an iteration':>19s}  "
          f"{'bits differ from full decode':>28s}  {'block errors':>12s}")
    for et_layer, total in zip(point.terminations, totals):
        print(f"{'et_layer ' + str(et_layer):<12s}  {total[TERM_EARLY]:11d}  "
              f"{total[TERM_INSIDE]:19d}  {total[TERM_DIFFER]:28d}  {total[TERM_ERRORS]:12d}")
    print()


def measure_point(pool, point, args, rows=None, model=None):
    """Sweep one single-transmission table; returns the gap of bit-true to floating point."""
    (snr_fixed, snr_float), to_eb_n0, points, term_sums = \
        sweep(pool, point, args, args.start, "--start")
    gap = snr_fixed - snr_float
    print(f"{'At 10% BLER':<16s}  {'Es/N0 dB':>9s}  {'Eb/N0 dB':>9s}")
    print(f"{'floating point':<16s}  {snr_float:9.2f}  {snr_float + to_eb_n0:9.2f}")
    print(f"{'bit-true':<16s}  {snr_fixed:9.2f}  {snr_fixed + to_eb_n0:9.2f}")
    print(f"{'gap':<16s}  {gap:9.2f}\n")
    if point.terminations:
        termination_summary(point, args, rows, points, term_sums, snr_fixed, model)
    return gap


def measure_harq(pool, point, args):
    """Sweep the HARQ point; returns the gaps of the byte and the 4-bit curves."""
    crossed, to_eb_n0, _, _ = sweep(pool, point, args, args.harq_start, "--harq-start")
    snr_float = crossed[-1]
    labels = ["bit-true, byte format"] + \
        [f"bit-true, 4-bit {','.join(map(str, levels))}" for levels in point.buffers[1:]]
    print(f"{'At 10% BLER of the second decode':<36s}  {'Es/N0 dB':>9s}  {'Eb/N0 dB':>9s}  "
          f"{'gap dB':>7s}")
    print(f"{'floating point, unquantized':<36s}  {snr_float:9.2f}  {snr_float + to_eb_n0:9.2f}")
    for label, snr in zip(labels, crossed):
        print(f"{label:<36s}  {snr:9.2f}  {snr + to_eb_n0:9.2f}  {snr - snr_float:7.2f}")
    print()
    return [snr - snr_float for snr in crossed[:-1]]


def level_table(text):
    try:
        levels = tuple(int(v) for v in text.split(","))
    except ValueError:
        levels = ()
    if len(levels) != 7 or levels[0] <= 0 or levels[-1] > LEVELS_MAX or \
            any(b <= a for a, b in zip(levels, levels[1:])):
        raise argparse.ArgumentTypeError(f"'{text}' is not L1,...,L7 with "
                                         f"0 < L1 < ... < L7 <= {LEVELS_MAX}")
    return levels


def parse_args():
    parser = argparse.ArgumentParser(
        description="Es/N0 of 10% BLER of the bit-true model and of floating-point weighted offset "
                    "min-sum, BG2 QPSK over AWGN, for a uniform offset table, a uniform weight "
                    "table and a HARQ retransmission with byte and 4-bit soft buffers, and the "
                    "mean decode cycles of iteration-level and layer-level early termination at "
                    "the uniform offset table")
    parser.add_argument("--quick", action="store_true", help="smoke run, 200 codeblocks a point")
    parser.add_argument("--points", nargs="+", choices=("offset", "weight", "harq"),
                        default=["offset", "weight", "harq"], help="points to measure")
    parser.add_argument("--zc", type=int, default=16)
    parser.add_argument("--filler", type=int, default=8, help="filler bits F")
    parser.add_argument("--e", type=int, default=256,
                        help="rate-matched length E of every transmission")
    parser.add_argument("--iters", type=int, default=8)
    parser.add_argument("--offset", type=int, default=1,
                        help="offset of the uniform offset table (format 0)")
    parser.add_argument("--weight", type=int, default=6,
                        help="weight in eighths of the uniform weight table (format 1)")
    parser.add_argument("--weight-offset", type=int, default=0,
                        help="offset beside the weight in the uniform weight table")
    parser.add_argument("--levels", type=level_table, action="append",
                        help="4-bit levels L1,...,L7 of the HARQ point, repeated to compare "
                             "tables; the first is checked (default "
                             f"{','.join(map(str, SB_LEVELS))})")
    parser.add_argument("--input-step", type=float, default=0.125,
                        help="LLR units of one step of the 8-bit stream LLR")
    parser.add_argument("--llr-scale", type=int, default=4, help="descriptor llr_scale, 16 = 1.0")
    parser.add_argument("--blocks", type=int, default=2000, help="codeblocks per point")
    parser.add_argument("--start", type=float, default=1.5, help="first Es/N0 in dB")
    parser.add_argument("--harq-start", type=float, default=-2.5,
                        help="first Es/N0 in dB of each transmission of the HARQ point")
    parser.add_argument("--step", type=float, default=0.1, help="Es/N0 step in dB")
    parser.add_argument("--limit", type=float, default=8.0, help="highest Es/N0 in dB")
    parser.add_argument("--seed", type=int, default=20261)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="worker processes")
    parser.add_argument("--build-dir", default=os.path.join(REPO, "build", "accuracy"))
    args = parser.parse_args()
    if args.quick:
        args.blocks = 200
        args.step = 0.25
    if not 0 <= args.offset <= 15 or not 0 <= args.weight_offset <= 15 or \
            not 0 <= args.weight <= 15:
        parser.error("offsets run from 0 to 15 and weights from 0 to 15 eighths")
    if args.jobs < 1:
        parser.error("--jobs is at least 1")
    args.levels = args.levels or [SB_LEVELS]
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


def measure(args):
    model = sk_model.Model(build_dir=args.build_dir)
    graph = Graph(args.zc)
    if model.zc_set(args.zc) != graph.set_index:
        raise MeasurementError("bit-true model and py3gpp disagree on the lifting-size set")
    for name in TERM_ENTRIES:
        if not hasattr(model.lib, name):
            raise MeasurementError(f"bit-true model has no {name}")
    channel_step = args.input_step * 16 / args.llr_scale
    kprime = KB * args.zc - args.filler
    rate = kprime / args.e
    code = sk_model.weight_code(args.weight)
    blocks = {}
    if "offset" in args.points or "weight" in args.points:
        blocks[(0,)] = Blocks(graph, args, np.random.default_rng(args.seed))
    if "harq" in args.points:
        blocks[HARQ_RVS] = Blocks(graph, args, np.random.default_rng(args.seed + 1), HARQ_RVS)

    print(f"BG2 Zc {args.zc}: K {KB * args.zc}, K' {kprime} (F {args.filler}), E {args.e}, "
          f"code rate {rate:.3f}, R {active_rows(graph, args.filler, args.e, (0,))}, "
          f"QPSK over AWGN, rv 0, new data")
    print(f"{args.iters} iterations, early termination off except where stated, "
          f"{args.blocks} codeblocks a point, "
          f"seed {args.seed}, the same codeblocks and noise for both tables, "
          f"{args.jobs} worker processes")
    print(f"Stream LLR step {args.input_step:g}, llr_scale {args.llr_scale} "
          f"({args.llr_scale / 16:g}), channel LSB {channel_step:g} LLR, "
          f"channel range +-{31 * channel_step:g} LLR")
    print()

    checks = []
    with make_pool(args, graph, blocks) as pool:
        if "offset" in args.points:
            print(f"Point 1: uniform offset {args.offset} ({args.offset * channel_step:g} LLR), "
                  f"format 0, weight 1.0, against floating-point offset min-sum")
            print(f"The same codeblocks are also decoded bit-true with early termination and "
                  f"min_iter 1, ending at iteration boundaries (et_layer 0) and after any row "
                  f"(et_layer 1). Their cycles are the mean of T(bg, R, k, b) over the "
                  f"codeblocks, cap {args.iters}.")
            rows = active_rows(graph, args.filler, args.e, (0,))
            point = Point((0,), 0, args.offset, WEIGHT_ONE, [None], ["bit-true"],
                          terminations=(0, 1))
            checks.append((f"uniform offset {args.offset}",
                           measure_point(pool, point, args, rows, model)))

        if "weight" in args.points:
            print(f"Point 2: uniform weight {args.weight}/8 = {args.weight / WEIGHT_ONE:g} "
                  f"(code {code}) and offset {args.weight_offset} "
                  f"({args.weight_offset * channel_step:g} LLR), format 1, against "
                  f"floating-point weighted min-sum with the same weight and offset")
            print("The default weight 0.75 is the scaling usual for normalized min-sum, which "
                  "corrects min-sum's overestimate of the check-node magnitude, and 3/4 is exact "
                  "in eighths. The default offset 0 leaves the weight alone in the update.")
            point = Point((0,), 1, args.weight_offset, args.weight, [None], ["bit-true"])
            checks.append((f"uniform weight {args.weight}/8, offset {args.weight_offset}",
                           measure_point(pool, point, args)))

        if "harq" in args.points:
            harq = blocks[HARQ_RVS]
            rows = active_rows(graph, args.filler, args.e, harq.starts)
            print(f"Point 3: HARQ, uniform offset {args.offset}, format 0. Each codeblock is "
                  f"sent as rv {HARQ_RVS[0]} (k0 {harq.starts[0]}) and then rv {HARQ_RVS[1]} "
                  f"(k0 {harq.starts[1]}) with new noise, both at the Es/N0 shown, and decoded "
                  f"after the second combine with R {rows}. Seed {args.seed + 1}.")
            print("The bit-true curves keep the first transmission in the model's soft buffer, "
                  "in the byte format and in the 4-bit format; the floating-point curve sums "
                  "both transmissions unquantized. Eb/N0 counts the energy of both.")
            names = ["byte"] + [f"4-bit {chr(ord('A') + i)}" if len(args.levels) > 1 else "4-bit"
                                for i in range(len(args.levels))]
            for i, levels in enumerate(args.levels):
                print(f"{names[i + 1]:<9s} levels L1..L7 {','.join(map(str, levels))}")
            point = Point(HARQ_RVS, 0, args.offset, WEIGHT_ONE, [None] + args.levels, names)
            gaps = measure_harq(pool, point, args)
            levels = ",".join(map(str, args.levels[0]))
            checks.append((f"HARQ, 4-bit levels {levels}", gaps[1]))
            harq_byte = gaps[0]
            harq_others = list(zip(args.levels[1:], gaps[2:]))

    # Checks, worst last
    print(f"{'Check':<40s}  {'gap dB':>7s}  {'target':>7s}  {'verdict':>8s}")
    for name, gap in checks:
        verdict = "met" if gap <= TARGET_GAP_DB else "missed"
        print(f"{name:<40s}  {gap:7.2f}  {TARGET_GAP_DB:7.2f}  {verdict:>8s}")
    if "harq" in args.points:
        print(f"{'HARQ, byte format':<40s}  {harq_byte:7.2f}  {'':>7s}  {'reported':>8s}")
        for levels, gap in harq_others:
            name = f"HARQ, 4-bit levels {','.join(map(str, levels))}"
            print(f"{name:<40s}  {gap:7.2f}  {'':>7s}  {'compared':>8s}")
    print()
    print(f"Worst of the {len(checks)} checks:")
    print(f"{'gap':<16s}  {max(gap for _, gap in checks):9.2f}")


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
