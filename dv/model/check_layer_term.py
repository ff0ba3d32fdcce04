#!/usr/bin/env python3
# =============================================================================
# check_layer_term.py : model check of layer-level early termination
# =============================================================================
import argparse
import os
import re
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "tests", "cases"))
import sk_model  # noqa: E402
from gen_cases import KB, NCOL, awgn_llr, encode, info_block, quantize, rate_match  # noqa: E402

# Model as it stood before layer-level termination, the reference for et_layer 0
REFERENCE = "25de5eb339424938371b3d5984500e1a27b46aeb"
# W table of the schedule package, indexed by graph, R and position
W_TABLE = "W_LAST"
BG_ROWS = (46, 42)
ST_MASK = 15


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def expect(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", text)


def flag(status, bit):
    return (status >> bit) & 1


# -----------------------------------------------------------------------------
# Reference build
# -----------------------------------------------------------------------------
def reference_model(build_dir):
    folder = os.path.join(build_dir, "reference")
    os.makedirs(folder, exist_ok=True)
    for name in ("sk_model.c", "sk_model.h"):
        text = subprocess.run(["git", "-C", HERE, "show", f"{REFERENCE}:dv/model/{name}"],
                              check=True, capture_output=True).stdout
        with open(os.path.join(folder, name), "wb") as f:
            f.write(text)
    target = os.path.join(folder, "libsk_model.so")
    subprocess.run(["gcc", "-O2", "-fPIC", "-shared", "-o", target,
                    os.path.join(folder, "sk_model.c")], check=True)
    return sk_model.Model(library=target)


# -----------------------------------------------------------------------------
# W table
# -----------------------------------------------------------------------------
def package_w(path):
    """W table of the schedule package as w[bg][R][b], or None when it has none."""
    with open(path) as f:
        text = re.sub(r"//[^\n]*", "", f.read())
    found = re.search(r"localparam\b[^=;]*\b" + W_TABLE + r"\s*=\s*\{(.*?)\};", text, re.S)
    if not found:
        return None
    values = [int(v, 16 if base in "hH" else 10 if base in "dD" else 2)
              for base, v in re.findall(r"'s?([dDhHbB])([0-9a-fA-F_]+)", found.group(1))]
    values = values[::-1]
    rows = len(values) // (2 * 47)
    return np.array(values).reshape(2, 47, rows)


def check_w(model, check):
    for bg in (0, 1):
        for rows in range(4, BG_ROWS[bg] + 1):
            w = [model.sched_w(bg, rows, b) for b in range(rows)]
            period = model.period(bg, rows)
            check.expect(w[-1] == period + model.tail(bg, rows) - 1,
                         f"BG{bg + 1} R {rows}: W(R - 1) {w[-1]}, P + T_TAIL - 1 "
                         f"{period + model.tail(bg, rows) - 1}")
            check.expect(min(w) >= 0 and all(a < b for a, b in zip(w, w[1:])),
                         f"BG{bg + 1} R {rows}: W not increasing or not periodic: {w}")
    table = package_w(sk_model.SCHED_PKG)
    if table is None:
        check.expect(False, f"the schedule package has no {W_TABLE}")
        return
    for bg in (0, 1):
        for rows in range(4, BG_ROWS[bg] + 1):
            for b in range(rows):
                check.expect(table[bg][rows][b] == model.sched_w(bg, rows, b),
                             f"BG{bg + 1} R {rows} b {b}: package W {table[bg][rows][b]}, "
                             f"model {model.sched_w(bg, rows, b)}")


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
class Case:
    def __init__(self, bg, zc, e, snr, seed, min_iter=1, max_iter=8, et_enable=1, crc=2):
        self.bg, self.zc, self.e, self.snr, self.seed = bg, zc, e, snr, seed
        self.min_iter, self.max_iter, self.et_enable, self.crc = min_iter, max_iter, et_enable, crc
        rng = np.random.default_rng(seed)
        block = info_block(rng, bg, zc, 0, crc)
        codeword = encode(bg, zc, block)
        f = rate_match(codeword, bg, zc, e, 0, 2, NCOL[bg] * zc, block)
        self.llr = quantize(awgn_llr(np.random.default_rng(seed + 1), f, snr), 0.5)
        self.info = block

    def run(self, model, et_layer=0, tau=0, iter_limit=0, deadline=(1 << 64) - 1, sb_addr=0x10000,
            min_iter=None, et_enable=None):
        h = model.open_job(bg=self.bg, zc=self.zc, qm=2, e=self.e, crc_type=self.crc,
                           llr_scale=16, sb_addr=sb_addr, et_enable=self.et_enable
                           if et_enable is None else et_enable,
                           min_iter=self.min_iter if min_iter is None else min_iter,
                           max_iter=self.max_iter, deadline=deadline)
        if et_layer:
            model.job_et_layer(h, et_layer)
        model.set_llr(h, self.llr)
        model.job_prepare(h)
        model.job_finish(h, tau, iter_limit)
        return h

    def describe(self):
        return (f"BG{self.bg} Zc {self.zc} E {self.e} {self.snr} dB seed {self.seed} "
                f"min {self.min_iter} max {self.max_iter} et {self.et_enable}")


def result(model, h, with_stop=True):
    """Every per-job result the model reports after finish."""
    writes = model.job_writes(h)
    zc = model.job_kprime(h)
    out = {
        "status": model.job_status(h),
        "iters": model.job_iters(h),
        "cap": model.job_cap(h),
        "rows": model.job_rows(h),
        "cycles": model.job_cycles(h),
        "decoded": model.job_decoded(h),
        "et_iter": model.job_et_iter(h),
        "writes": writes,
        "bits": model.out_bits(h).tobytes(),
        "hard": bytes(model.job_hard_bit(h, n) & 1 for n in range(0, zc, 7)),
        "list": tuple((model.job_write_iter(h, n), model.job_write_row(h, n),
                       model.job_write_col(h, n), model.job_write_cycle(h, n),
                       model.job_write_lane(h, n, n % 3)) for n in range(writes)),
    }
    if with_stop:
        out["stop_pos"] = model.job_stop_pos(h)
    return out


def app_signs(model, h, bg, zc):
    """Sign of every written column after the last write in the job's list."""
    signs = {}
    for n in reversed(range(model.job_writes(h))):
        col = model.job_write_col(h, n)
        if col not in signs:
            signs[col] = np.array([model.job_write_lane(h, n, lane) < 0 for lane in range(zc)])
    return signs


def syndrome_zero(model, h, bg, zc, rows):
    bgi = bg - 1
    signs = app_signs(model, h, bgi, zc)
    zset = model.zc_set(zc)
    for edge_row in range(rows):
        check = np.zeros(zc, dtype=bool)
        for e in range(model.graph_edges(bgi)):
            if model.edge_row(bgi, e) != edge_row:
                continue
            shift = model.shift(bgi, zset, e) % zc
            check ^= np.roll(signs[model.edge_col(bgi, e)], -shift)
        if check.any():
            return False
    return True


def hard_matches_signs(model, h, bg, zc):
    signs = app_signs(model, h, bg - 1, zc)
    for n in range(0, KB[bg] * zc, 5):
        if model.job_hard_bit(h, n) != int(signs[n // zc][n % zc]):
            return False
    return True


def cases():
    """Graphs, sizes and rates from R = 4 to full, at SNRs from heavy to light."""
    out = []
    seed = 100
    for bg, zc, e in ((1, 16, 400), (1, 16, 720), (1, 32, 2100), (2, 16, 320), (2, 32, 1000),
                      (2, 8, 1400), (1, 8, 1000)):
        for snr in (0.0, 1.5, 2.5, 3.5, 5.0):
            for min_iter, max_iter in ((1, 8), (2, 6), (3, 12)):
                out.append(Case(bg, zc, e, snr, seed, min_iter, max_iter))
                seed += 2
    return out


# -----------------------------------------------------------------------------
# et_layer 0 against the reference build, and with et_enable 0
# -----------------------------------------------------------------------------
def limit_meets_test(limit, iters, cap, et_iter):
    """The decode ended on its iteration limit below the cap, at the iteration where the
    termination test passed, which is early by Numerics Specification section 5.2."""
    return 0 < limit < cap and iters == limit and et_iter == limit


def check_off(model, reference, jobs, check):
    """Every result as the reference, except EARLY_TERM where the limit meets the test."""
    limited = 0
    at_cap = 0
    for c in jobs:
        bgi = c.bg - 1
        capped = 100 + model.decode_time(bgi, BG_ROWS[bgi], 3)
        for tau, limit, deadline in ((0, 0, (1 << 64) - 1), (0, 2, (1 << 64) - 1),
                                     (100, 0, capped), (100, 2, capped), (100, 3, capped)):
            for et_enable in (0, 1):
                ref = c.run(reference, tau=tau, iter_limit=limit, deadline=deadline,
                            et_enable=et_enable)
                new = c.run(model, tau=tau, iter_limit=limit, deadline=deadline,
                            et_enable=et_enable)
                expected = result(reference, ref, with_stop=False)
                seen = result(model, new)
                stop = seen.pop("stop_pos")

                # the one difference from the reference
                if expected["decoded"] and limit_meets_test(limit, expected["iters"],
                                                            expected["cap"], expected["et_iter"]):
                    check.expect(not flag(expected["status"], sk_model.FL_EARLY_TERM) and
                                 not flag(expected["status"], sk_model.FL_NOT_CONFIRMED),
                                 f"{c.describe()} tau {tau} limit {limit}: reference status "
                                 f"{expected['status']:#x} where the limit meets the test")
                    expected["status"] |= 1 << sk_model.FL_EARLY_TERM
                    limited += 1
                elif expected["decoded"] and limit == expected["cap"] == expected["et_iter"]:
                    at_cap += 1

                same = seen == expected
                check.expect(same, f"{c.describe()} tau {tau} limit {limit}: et_layer 0 differs "
                             f"from the reference: " + ", ".join(
                                 k for k in expected if expected[k] != seen[k]))
                rows = model.job_rows(new)
                check.expect(stop == (rows - 1 if seen["decoded"] else 0),
                             f"{c.describe()}: et_layer 0 stop position {stop}")
                if not et_enable:
                    ignored = c.run(model, et_layer=1, tau=tau, iter_limit=limit,
                                    deadline=deadline, et_enable=0)
                    check.expect(result(model, ignored) == dict(seen, stop_pos=stop),
                                 f"{c.describe()}: et_layer changes a job without et_enable")
                    model.job_close(ignored)
                reference.job_close(ref)
                model.job_close(new)
    print(f"{limited} et_layer 0 jobs differ from the reference by EARLY_TERM alone, "
          f"ended on an iteration limit below the cap where the test passed, {at_cap} as the "
          "reference at the cap")
    check.expect(limited > 0, "no et_layer 0 job ended on its limit where the test passed")


# -----------------------------------------------------------------------------
# et_layer 1
# -----------------------------------------------------------------------------
def check_on(model, jobs, check):
    stops = {}
    deferred = 0
    limited = 0
    at_cap = 0
    for c in jobs:
        # the last setting ends on a limit at the cap, which is not early
        low = max(2, c.min_iter)
        for tau, limit, fits in ((0, 0, 0), (0, 2, 0), (100, low, low)):
            deadline = (1 << 64) - 1
            if fits:
                probe = c.run(model)
                deadline = tau + model.decode_time(c.bg - 1, model.job_rows(probe), fits)
                model.job_close(probe)
            base = c.run(model, tau=tau, iter_limit=limit, deadline=deadline)
            layer = c.run(model, et_layer=1, tau=tau, iter_limit=limit, deadline=deadline)
            name = f"{c.describe()} limit {limit}" + (f" cap {fits}" if fits else "")
            bgi = c.bg - 1
            rows = model.job_rows(layer)
            status = model.job_status(layer)
            k = model.job_iters(layer)
            b = model.job_stop_pos(layer)
            k_iter = model.job_iters(base)
            cap = model.job_cap(layer)
            end = min(cap, limit or 99)

            # never later than the iteration-level stop
            check.expect((k, b) <= (k_iter, rows - 1),
                         f"{name}: layer stop ({k}, {b}) after the iteration stop {k_iter}")

            # min_iter on a stop by the test, else the end boundary as today, which is early
            # when the limit ends the decode below the cap where the test passes
            early = (k, b) < (end, rows - 1)
            if fits:
                check.expect(cap == fits, f"{name}: cap {cap}")
            if limit and (k, b) == (end, rows - 1):
                free = c.run(model, et_layer=1, tau=tau)
                if (model.job_iters(free), model.job_stop_pos(free)) == (end, rows - 1):
                    check.expect(flag(model.job_status(free), sk_model.FL_EARLY_TERM),
                                 f"{name}: no EARLY_TERM without the limit")
                    early = end < cap
                    limited += early
                    at_cap += not early
                model.job_close(free)
            check.expect(flag(status, sk_model.FL_EARLY_TERM) == early,
                         f"{name}: EARLY_TERM {flag(status, sk_model.FL_EARLY_TERM)} at ({k}, {b}),"
                         f" end boundary {end}")
            check.expect((k, b) <= (end, rows - 1),
                         f"{name}: stop ({k}, {b}) after the end boundary {end}")
            if early:
                check.expect(k > c.min_iter or (k == c.min_iter and b == rows - 1),
                             f"{name}: stop ({k}, {b}) before min_iter {c.min_iter}")
                check.expect(not flag(status, sk_model.FL_NOT_CONFIRMED),
                             f"{name}: NOT_CONFIRMED on a layer-level stop")
            if b == rows - 1:
                check.expect(flag(status, sk_model.FL_NOT_CONFIRMED) ==
                             flag(model.job_status(base), sk_model.FL_NOT_CONFIRMED) or k != k_iter,
                             f"{name}: NOT_CONFIRMED differs at a boundary end")

            # finish cycle, writes and their data
            expect = (model.t_start() + (k - 1) * model.period(bgi, rows) +
                      model.sched_w(bgi, rows, b) + 1)
            check.expect(model.job_cycles(layer) == expect,
                         f"{name}: cycles {model.job_cycles(layer)}, T(k {k}, b {b}) {expect}")
            if b == rows - 1:
                check.expect(model.job_cycles(layer) == model.decode_time(bgi, rows, k),
                             f"{name}: boundary end off today's T")
            writes = model.job_writes(layer)
            full = result(model, base)["list"] if False else None
            last = writes - 1
            check.expect(writes > 0 and model.job_write_iter(layer, last) == k and
                         model.job_write_row(layer, last) == model_row(model, bgi, rows, b) and
                         model.job_write_cycle(layer, last) + 1 == model.job_cycles(layer),
                         f"{name}: write list does not end with the stop row")
            prefix = min(writes, model.job_writes(base))
            same = all(model.job_write_lane(layer, n, lane) == model.job_write_lane(base, n, lane)
                       and model.job_write_col(layer, n) == model.job_write_col(base, n)
                       for n in range(0, prefix, 11) for lane in range(0, c.zc, 5))
            check.expect(same, f"{name}: writes before the stop differ from the full decode")
            del full

            # hard decisions after the stop row, and the syndrome
            check.expect(hard_matches_signs(model, layer, c.bg, c.zc),
                         f"{name}: hard decisions are not the APP signs after the stop row")
            if not flag(status, sk_model.FL_NOT_CONFIRMED):
                check.expect(syndrome_zero(model, layer, c.bg, c.zc, rows),
                             f"{name}: counter at R but the syndrome is not zero")
            if not flag(status, sk_model.FL_CRC_FAIL):
                check.expect(np.array_equal(model.out_bits(layer), c.info[:len(c.info)]),
                             f"{name}: CRC passed on wrong bits")

            if limit == 0 and early:
                stops.setdefault((c.bg, rows), set()).add(b)
            if c.min_iter > 1 and limit == 0:
                free = c.run(model, et_layer=1, min_iter=1)
                if model.job_iters(free) < c.min_iter:
                    deferred += 1
                    check.expect((k, b) == (c.min_iter, rows - 1),
                                 f"{name}: deferred stop at ({k}, {b}), expected "
                                 f"({c.min_iter}, {rows - 1})")
                model.job_close(free)
            model.job_close(base)
            model.job_close(layer)
    print(f"{limited} et_layer 1 jobs ended on an iteration limit below the cap where the test "
          f"passed, {at_cap} at the cap")
    return stops, deferred, limited


def model_row(model, bgi, rows, b):
    active = [r for r in (model.row_order(bgi, i) for i in range(model.graph_rows(bgi)))
              if r < rows]
    return active[b]


def check_smallest(model, check):
    """At R = 4 of both graphs, stops by the test at every schedule position."""
    jobs = [Case(1, 16, 370, 8.0, 9000 + 2 * seed, 1, 12) for seed in range(40)]
    jobs += [Case(2, 16, 180, 8.0, 9000 + 2 * seed, 1, 12) for seed in range(40)]
    stops, _, _ = check_on(model, jobs, check)
    for bg in (1, 2):
        seen = sorted(stops.get((bg, 4), ()))
        print(f"BG{bg} R 4: stops by the test at positions {seen}")
        check.expect(seen == [0, 1, 2, 3], f"BG{bg} R 4: stop positions {seen}")


def check_batch(model, check):
    """One setting at moderate SNR: the stop position spreads over the schedule."""
    positions = []
    for seed in range(40):
        c = Case(1, 16, 720, 2.0, 5000 + 2 * seed, 1, 12)
        h = c.run(model, et_layer=1)
        if model.job_iters(h) and flag(model.job_status(h), sk_model.FL_EARLY_TERM):
            positions.append(model.job_stop_pos(h))
        model.job_close(h)
    distinct = sorted(set(positions))
    print(f"BG1 Zc 16 E 720 at 2.0 dB: {len(positions)} of 40 stopped early, "
          f"positions {distinct}")
    check.expect(len(distinct) >= 4, f"stop positions {distinct}, expected four or more")


def check_shared(model, jobs, check):
    """Jobs interleaved and finished out of order report what they report alone."""
    picked = jobs[::9][:6]
    alone = []
    for c in picked:
        h = c.run(model, et_layer=1)
        alone.append(result(model, h))
        model.job_close(h)
    handles = []
    for i, c in enumerate(picked):
        h = model.open_job(bg=c.bg, zc=c.zc, qm=2, e=c.e, crc_type=c.crc, llr_scale=16,
                           sb_addr=0x100000 + 0x10000 * i, et_enable=1, min_iter=c.min_iter,
                           max_iter=c.max_iter, et_layer=1 if i % 2 == 0 else 0)
        model.set_llr(h, c.llr)
        handles.append(h)
    for i, h in enumerate(handles):
        if i % 2:
            model.job_et_layer(h, 1)
    for h in reversed(handles):
        model.job_prepare(h)
    for h in handles[1::2] + handles[0::2]:
        model.job_finish(h, 0, 0)
    for i, h in enumerate(handles):
        check.expect(result(model, h) == alone[i], f"{picked[i].describe()}: result depends on "
                     "other open jobs")
        model.job_close(h)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--no-reference", action="store_true",
                        help="skip the comparison with the model before layer-level termination")
    args = parser.parse_args()

    build = os.environ.get("SK_BUILD", os.path.join(sk_model.REPO, "build", "model"))
    model = sk_model.Model()
    model.load_offsets(0, sk_model.uniform_image(1))
    check = Checker()
    check_w(model, check)
    jobs = cases()

    if args.no_reference:
        print("note: reference comparison skipped")
        check.failed += 1
    else:
        reference = reference_model(build)
        reference.load_offsets(0, sk_model.uniform_image(1))
        check_off(model, reference, jobs, check)

    stops, deferred, limited = check_on(model, jobs, check)
    for key in sorted(stops):
        print(f"BG{key[0]} R {key[1]}: stops by the test at positions {sorted(stops[key])}")
    check.expect(deferred > 0, "no job had its stop deferred by min_iter")
    print(f"{deferred} stops deferred by min_iter")
    check.expect(limited > 0, "no et_layer 1 job ended on its limit where the test passed")
    check_smallest(model, check)
    check_batch(model, check)
    check_shared(model, jobs, check)
    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
