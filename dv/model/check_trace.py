#!/usr/bin/env python3
# =============================================================================
# check_trace.py : model check of the convergence trace
# =============================================================================
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "tests", "cases"))
import sk_model  # noqa: E402
from gen_cases import awgn_llr, encode, info_block, quantize, rate_match, NCOL  # noqa: E402

BG_ROWS = (46, 42)
COL_MAX = 68
UNSAT_MASK = (1 << sk_model.TRACE_UNSAT_BITS) - 1
TRACE_BASE = 0x80_0000_0000
NO_DEADLINE = (1 << 64) - 1
BUFFER = 0x40000


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.seen = {}

    def expect(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", text)

    def note(self, what):
        self.seen[what] = self.seen.get(what, 0) + 1


def flag(status, bit):
    return (status >> bit) & 1


def split(word):
    return word & UNSAT_MASK, word >> sk_model.TRACE_UNSAT_BITS


# -----------------------------------------------------------------------------
# Channel of one codeword
# -----------------------------------------------------------------------------
class Case:
    def __init__(self, bg, zc, e, snr, seed):
        self.bg, self.zc, self.e, self.snr, self.seed = bg, zc, e, snr, seed
        rng = np.random.default_rng(seed)
        block = info_block(rng, bg, zc, 0, 2)
        codeword = encode(bg, zc, block)
        f = rate_match(codeword, bg, zc, e, 0, 2, NCOL[bg] * zc, block)
        self.llr = quantize(awgn_llr(np.random.default_rng(seed + 1), f, snr), 0.5)

    def describe(self):
        return f"BG{self.bg} Zc {self.zc} E {self.e} {self.snr} dB seed {self.seed}"

    def run(self, model, tau=0, limit=0, stored=0, new_data=1, **settings):
        h = model.open_job(bg=self.bg, zc=self.zc, qm=2, e=self.e, crc_type=2, sb_addr=BUFFER,
                           new_data=new_data, stored=stored, **settings)
        if not stored:
            model.set_llr(h, self.llr)
        model.job_prepare(h)
        model.job_finish(h, tau, limit)
        return h


# -----------------------------------------------------------------------------
# Counts recomputed from the model's own APP writes
# -----------------------------------------------------------------------------
def replay(model, h, bg, zc):
    """(unsat, flips) of every position of every iteration the decode ran to its
    cap, from the loaded APP columns and the written ones. A write's flips are
    the lanes whose sign changed against the column as the row read it, and a
    row's parity is taken over its written columns in the row's rotation."""
    bgi = bg - 1
    zset = model.zc_set(zc)
    edges = {}
    for e in range(model.graph_edges(bgi)):
        edges.setdefault(model.edge_row(bgi, e), []).append(
            (model.edge_col(bgi, e), model.shift(bgi, zset, e) % zc))
    state = {c: np.array([model.job_app_load(h, c, lane) for lane in range(zc)])
             for c in range(COL_MAX)}

    counts = {}
    total = model.job_writes_upto(h, 32)
    n = 0
    position = {}
    while n < total and model.job_write_iter(h, n) > 0:
        k = model.job_write_iter(h, n)
        r = model.job_write_row(h, n)
        flips = 0
        while n < total and model.job_write_iter(h, n) == k and model.job_write_row(h, n) == r:
            c = model.job_write_col(h, n)
            data = np.array([model.job_write_lane(h, n, lane) for lane in range(zc)])
            flips += int(np.count_nonzero((state[c] < 0) != (data < 0)))
            state[c] = data
            n += 1
        parity = np.zeros(zc, dtype=bool)
        for c, s in edges[r]:
            parity ^= np.roll(state[c] < 0, -s)
        b = position.get(k, 0)
        position[k] = b + 1
        counts[(k, b)] = (int(np.count_nonzero(parity)), flips)
    return counts


def expected_trace(model, h, counts):
    words = [0] * sk_model.TRACE_WORDS
    if not model.job_decoded(h):
        return words
    rows = model.job_rows(h)
    iters = model.job_iters(h)
    for k in range(1, iters + 1):
        last = model.job_stop_pos(h) if k == iters else rows - 1
        unsat = sum(counts[(k, b)][0] for b in range(last + 1))
        flips = sum(counts[(k, b)][1] for b in range(last + 1))
        words[k - 1] = (flips << sk_model.TRACE_UNSAT_BITS) | unsat
    return words


def check_job(model, check, h, case, tag, layer=False):
    bg, zc = case.bg, case.zc
    name = f"{case.describe()} {tag}"
    trace = model.trace(h)
    if not model.job_decoded(h):
        check.expect(trace == [0] * sk_model.TRACE_WORDS,
                     f"{name}: trace of a job not decoded holds {trace}")
        check.note(f"code {model.job_status(h) & 15}")
        return
    counts = replay(model, h, bg, zc)
    rows = model.job_rows(h)
    max_iter = max(k for k, _ in counts)

    # running words of every row, also of iterations past the end
    bad = [(k, b) for (k, b) in counts
           if model.job_trace_running(h, k, b) != (
               (sum(counts[(k, q)][1] for q in range(b + 1)) << sk_model.TRACE_UNSAT_BITS)
               | sum(counts[(k, q)][0] for q in range(b + 1)))]
    check.expect(not bad, f"{name}: running words differ from the replay at {bad[:4]}")

    expected = expected_trace(model, h, counts)
    check.expect(trace == expected, f"{name}: trace {trace}, from the writes {expected}")

    # bounds of the job
    edges = sum(model.row_deg(bg - 1, r) for r in range(rows))
    for k in range(1, max_iter + 1):
        unsat, flips = split(model.job_trace_running(h, k, rows - 1))
        check.expect(unsat <= rows * zc and flips <= edges * zc,
                     f"{name}: iteration {k} counts {unsat} and {flips} above {rows * zc} and "
                     f"{edges * zc}")

    # NOT_CONFIRMED against the last word, with either termination test
    iters = model.job_iters(h)
    status = model.job_status(h)
    check.expect(flag(status, sk_model.FL_NOT_CONFIRMED) == (trace[iters - 1] != 0),
                 f"{name}: NOT_CONFIRMED {flag(status, sk_model.FL_NOT_CONFIRMED)} with the "
                 f"last word {trace[iters - 1]:#x}")
    if not layer and flag(status, sk_model.FL_EARLY_TERM):
        check.note("iteration stop")
    elif layer and flag(status, sk_model.FL_EARLY_TERM) and model.job_stop_pos(h) < rows - 1:
        check.note("layer stop inside an iteration")
    if any(w == 0 for w in trace[:iters]):
        check.note("zero word")
    if trace[iters - 1] != 0:
        check.note("nonzero last word")


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def cases():
    out = []
    seed = 300
    for bg, zc, e in ((1, 8, 400), (1, 16, 900), (2, 16, 360), (2, 32, 1200), (2, 4, 500)):
        for snr in (1.0, 4.0):
            out.append(Case(bg, zc, e, snr, seed))
            seed += 2
    return out


SETTINGS = (
    ("off", dict(et_enable=0, max_iter=6)),
    ("iteration", dict(et_enable=1, min_iter=1, max_iter=10)),
    ("layer", dict(et_enable=1, et_layer=1, min_iter=1, max_iter=10)),
    ("layer min 3", dict(et_enable=1, et_layer=1, min_iter=3, max_iter=10)),
    ("layer without et_enable", dict(et_enable=0, et_layer=1, max_iter=4)),
)


def check_decodes(model, check, jobs):
    for case in jobs:
        for tag, settings in SETTINGS:
            h = case.run(model, trace=1, trace_addr=TRACE_BASE, **settings)
            layer = settings["et_enable"] and settings.get("et_layer", 0)
            check_job(model, check, h, case, tag, layer)
            model.job_close(h)

        # a time load that ends the decode at a boundary below its cap
        h = case.run(model, trace=1, trace_addr=TRACE_BASE, limit=2, max_iter=6)
        check_job(model, check, h, case, "limit 2")
        check.expect(model.job_iters(h) == 2 and model.trace(h)[2:] == [0] * 30,
                     f"{case.describe()}: limited decode ran {model.job_iters(h)} iterations")
        model.job_close(h)


def check_codes(model, check, case):
    name = case.describe()

    # unaligned trace address: INVALID with trace 1, ignored with trace 0
    h = case.run(model, trace=1, trace_addr=TRACE_BASE + 64)
    check.expect(model.job_status(h) & 15 == sk_model.INVALID and not model.job_valid(h),
                 f"{name}: trace at an unaligned address, status {model.job_status(h):#x}")
    check_job(model, check, h, case, "unaligned")
    model.job_close(h)
    for addr in (TRACE_BASE + 64, TRACE_BASE + 1, (1 << 40) - 1):
        h = case.run(model, trace=0, trace_addr=addr)
        check.expect(model.job_valid(h) and model.job_decoded(h),
                     f"{name}: trace 0 with address {addr:#x}, status {model.job_status(h):#x}")
        model.job_close(h)
    h = case.run(model, trace=1, trace_addr=TRACE_BASE + 128 * 5)
    check.expect(model.job_decoded(h), f"{name}: aligned trace address, status "
                 f"{model.job_status(h):#x}")
    model.job_close(h)

    # no decode: deadline skip, invalid bank, no data
    h = case.run(model, trace=1, trace_addr=TRACE_BASE, tau=100, deadline=100, min_iter=1)
    check.expect(model.job_status(h) & 15 == sk_model.DEADLINE_SKIP,
                 f"{name}: deadline at start, status {model.job_status(h):#x}")
    check_job(model, check, h, case, "deadline skip")
    model.job_close(h)
    h = case.run(model, trace=1, trace_addr=TRACE_BASE, ofs_bank=1)
    check.expect(model.job_status(h) & 15 == sk_model.BANK_INVALID,
                 f"{name}: invalid bank, status {model.job_status(h):#x}")
    check_job(model, check, h, case, "bank invalid")
    model.job_close(h)
    h = model.open_job(bg=case.bg, zc=case.zc, qm=2, e=case.e, trace=1, trace_addr=TRACE_BASE)
    model.job_packet(h, sk_model.PKT_NONE)
    model.job_prepare(h)
    model.job_finish(h, 0, 0)
    check.expect(model.job_status(h) & 15 == sk_model.NO_DATA,
                 f"{name}: no packet, status {model.job_status(h):#x}")
    check_job(model, check, h, case, "no data")
    model.job_close(h)


def check_stored(model, check, case):
    """A stored job with its writer's settings decodes the same data, so its
    trace is the writer's, and a stored job without a usable buffer has none."""
    name = case.describe()
    model.sb_forget(BUFFER)
    settings = dict(et_enable=1, et_layer=1, max_iter=8)
    writer = case.run(model, trace=1, trace_addr=TRACE_BASE, **settings)
    stored = case.run(model, trace=1, trace_addr=TRACE_BASE + 128, stored=1, new_data=0,
                      **settings)
    check.expect(model.trace(stored) == model.trace(writer),
                 f"{name}: stored job trace {model.trace(stored)}, writer {model.trace(writer)}")
    check_job(model, check, stored, case, "stored", True)
    model.job_close(writer)
    model.job_close(stored)
    model.sb_forget(BUFFER)
    h = case.run(model, trace=1, trace_addr=TRACE_BASE, stored=1, new_data=0)
    check.expect(model.job_status(h) & 15 == sk_model.NO_BUFFER,
                 f"{name}: stored job on no buffer, status {model.job_status(h):#x}")
    check_job(model, check, h, case, "no buffer")
    model.job_close(h)


def main():
    model = sk_model.Model()
    model.load_offsets(0, sk_model.uniform_image(1))
    check = Checker()
    jobs = cases()
    check_decodes(model, check, jobs)
    for case in jobs[::3]:
        check_codes(model, check, case)
        check_stored(model, check, case)

    for what in ("iteration stop", "layer stop inside an iteration", "zero word",
                 "nonzero last word", "code 1", "code 2", "code 4", "code 5", "code 6"):
        count = check.seen.get(what, 0)
        print(f"{what}: {count} jobs")
        check.expect(count > 0, f"no job with {what}")
    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
