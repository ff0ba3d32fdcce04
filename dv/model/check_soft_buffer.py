#!/usr/bin/env python3
# =============================================================================
# check_soft_buffer.py : model check of the 4-bit soft-buffer format
# =============================================================================
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import sk_model  # noqa: E402

# -----------------------------------------------------------------------------
# Format constants, written out from the Interface Specification
# -----------------------------------------------------------------------------
MAGIC = 0x5342
SIGN = 8
VALUES = range(-31, 32)
REVIEW_LEVELS = (2, 4, 7, 11, 16, 22, 31)
FIXED_TABLES = [
    (1, 2, 3, 4, 5, 6, 7),
    (25, 26, 27, 28, 29, 30, 31),
    (1, 6, 11, 16, 21, 26, 31),
    (1, 3, 6, 10, 15, 21, 31),
    REVIEW_LEVELS,
]
# worked codes of the Numerics Specification, section 3.8: value, nibble, stored value
WORKED = ((0, 0x0, 0), (1, 0x1, 2), (-1, 0x9, -2), (5, 0x2, 4), (6, 0x3, 7), (9, 0x4, 11),
          (-9, 0xC, -11), (-26, 0xE, -22), (27, 0x7, 31), (-31, 0xF, -31))
KB = {1: 22, 2: 10}
NCOL = {1: 66, 2: 50}
ADDRESS = 0x40000


def random_table(rng):
    return tuple(int(v) for v in np.sort(rng.choice(np.arange(1, 32), 7, replace=False)))


def nearest_code(value, levels):
    """Nearest of +-L0..L7 by direct search, a tie going to the larger magnitude."""
    table = (0,) + tuple(levels)
    magnitude = abs(value)
    best = 0
    for q in range(8):
        if abs(magnitude - table[q]) <= abs(magnitude - table[best]):
            best = q
    return (SIGN if value < 0 and best > 0 else 0) | best


def level_of(code, levels):
    table = (0,) + tuple(levels)
    return -table[code & 7] if code & SIGN else table[code & 7]


def nibble(image, p):
    return (int(image[32 + p // 2]) >> (4 * (p & 1))) & 15


def expected_header(bg, zc, ncb, filler, writer, coverage, levels, pending=0, write_error=0,
                    zero_old=0):
    header = np.zeros(32, dtype=np.uint8)
    words = [0] * 8
    words[0] = MAGIC | (bg - 1) << 16 | pending << 17 | write_error << 18 | zero_old << 19
    words[1] = zc | ncb << 16
    words[2] = filler
    words[3] = writer
    for c in range(68):
        if coverage[c]:
            words[4 + c // 32] |= 1 << (c % 32)
    if levels is not None:
        words[0] |= 1 << 20
        for i, level in enumerate(levels, 1):
            words[6 + i // 4] |= level << (8 * (i % 4))
    for w, value in enumerate(words):
        for b in range(4):
            header[4 * w + b] = (value >> (8 * b)) & 255
    return header


class Checker:
    def __init__(self, model):
        self.model = model
        self.passed = 0
        self.failed = 0

    def expect(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", text)

    # -------------------------------------------------------------------------
    # Quantizer
    # -------------------------------------------------------------------------
    def quantizer(self, tables):
        m = self.model
        for levels in tables:
            seen = [m.quantize(v, levels) for v in VALUES]
            wanted = [nearest_code(v, levels) for v in VALUES]
            bad = [(v, s, w) for v, s, w in zip(VALUES, seen, wanted) if s != w]
            self.expect(not bad, f"quantizer under {levels}: value, code, expected {bad[:4]}")

    def worked_codes(self):
        m = self.model
        bad = [(v, m.quantize(v, REVIEW_LEVELS)) for v, code, stored in WORKED
               if m.quantize(v, REVIEW_LEVELS) != code or m.dequantize(code, REVIEW_LEVELS) != stored]
        self.expect(not bad, f"worked codes under {REVIEW_LEVELS}: {bad}")

    def idempotence(self, tables):
        m = self.model
        for levels in tables:
            bad = []
            for code in range(16):
                value = m.dequantize(code, levels)
                if value != level_of(code, levels):
                    bad.append(("value", code, value))
                elif code != SIGN and m.quantize(value, levels) != code:
                    bad.append(("code", code, m.quantize(value, levels)))
            if m.dequantize(SIGN, levels) != 0:
                bad.append(("code (1, 0)", SIGN, m.dequantize(SIGN, levels)))
            self.expect(not bad, f"dequantize then quantize under {levels}: {bad[:4]}")

    def table_rule(self, rng):
        m = self.model
        bad = []
        for _ in range(2000):
            levels = tuple(int(v) for v in rng.integers(0, 32, 7))
            if rng.random() < 0.5:
                levels = tuple(sorted(levels))
            rule = levels[0] > 0 and all(b > a for a, b in zip(levels, levels[1:]))
            if m.levels_valid(levels) != rule:
                bad.append(levels)
        self.expect(not bad, f"level table rule: {bad[:4]}")

    # -------------------------------------------------------------------------
    # Jobs on the model's own soft-buffer store
    # -------------------------------------------------------------------------
    def send(self, rng, job_id, rv, e, new_data, sb_format, levels, geometry, scale=16, **extra):
        bg, zc, ncb, filler = geometry
        m = self.model
        h = m.open_job(job_id=job_id, bg=bg, zc=zc, qm=2, e=e, rv=rv, ncb=ncb, filler=filler,
                       llr_scale=scale, sb_addr=ADDRESS, new_data=new_data, max_iter=1,
                       sb_format=sb_format, levels=levels)
        if extra.get("read_error") or extra.get("write_error"):
            m.job_inject(h, extra.get("read_error", 0), extra.get("write_error", 0))
        if "packet" in extra:
            m.job_packet(h, extra["packet"])
        m.set_llr(h, rng.integers(-128, 128, e))
        status = m.job_prepare(h)
        return h, status

    def job_views(self, h, geometry):
        bg, zc, ncb, filler = geometry
        m = self.model
        new = np.array([m.job_new_sum(h, p) for p in range(ncb)])
        covered = np.array([m.job_covered(h, p) for p in range(ncb)], dtype=bool)
        combined = np.array([m.job_combined(h, p) for p in range(ncb)])
        load = np.array([m.job_app_load(h, 2 + p // zc, p % zc) for p in range(ncb)])
        return new, covered, combined, load

    def check_image(self, name, h, geometry, writer, levels, old_values, coverage_old,
                    zero_old=0, write_error=0):
        """Combined values, APP load, header and data nibbles against old values."""
        bg, zc, ncb, filler = geometry
        m = self.model
        new, covered, combined, load = self.job_views(h, geometry)
        fillers = np.zeros(ncb, dtype=bool)
        fillers[KB[bg] * zc - filler - 2 * zc:KB[bg] * zc - 2 * zc] = True
        wanted = np.clip(old_values + new, -31, 31)
        wanted[fillers] = 31
        self.expect(np.array_equal(combined, wanted), f"{name}: combined = sat31(old + new)")
        self.expect(np.array_equal(load, combined), f"{name}: APP bank holds the combined values")

        coverage = np.array(coverage_old, dtype=bool)
        for p in np.nonzero(covered)[0]:
            coverage[p // zc + 2] = True
        image = m.sb_image(h)
        span = 32 + 32 * -(-ncb // 64)
        self.expect(len(image) == span, f"{name}: image of {len(image)} bytes, {span} expected")
        header = expected_header(bg, zc, ncb, filler, writer, coverage, levels,
                                 zero_old=zero_old, write_error=write_error)
        self.expect(np.array_equal(image[:32], header),
                    f"{name}: header {image[:32].tolist()}, expected {header.tolist()}")
        codes = np.array([nibble(image, p) for p in range(ncb)])
        wanted_codes = np.array([nearest_code(v, levels) for v in combined])
        self.expect(np.array_equal(codes, wanted_codes), f"{name}: data nibbles are the codes")
        padding = [nibble(image, p) for p in range(ncb, 2 * (span - 32))]
        self.expect(not any(padding), f"{name}: nibbles past Ncb are 0")
        store = m.sb_store(ADDRESS, span)
        self.expect(np.array_equal(store, image), f"{name}: store holds the image")
        return image, coverage

    def harq_process(self, rng, geometry, levels):
        """rv 0 with repetition, then a short rv 2 that leaves positions untouched."""
        bg, zc, ncb, filler = geometry
        m = self.model
        tag = f"BG{bg} Zc {zc} Ncb {ncb} F {filler} {levels}"
        m.sb_forget(ADDRESS)

        h, status = self.send(rng, 1, 0, 2 * (ncb - filler) + 34, 1, 1, levels, geometry)
        self.expect(m.job_valid(h) == 1 and m.job_sb_mode(h) == sk_model.SB_WRITTEN,
                    f"{tag} first: valid and written")
        self.expect(status & 0xFFF0 == 0, f"{tag} first: flags {status:#x}")
        first, coverage = self.check_image(f"{tag} first", h, geometry, 1, levels,
                                           np.zeros(ncb, dtype=int), np.zeros(68, dtype=bool))
        m.job_close(h)
        stored = np.array([level_of(nibble(first, p), levels) for p in range(ncb)])

        h, status = self.send(rng, 2, 2, 2 * (ncb // 5), 0, 1, levels, geometry, scale=9)
        self.expect(status & 0xFFF0 == 0, f"{tag} second: flags {status:#x}")
        second, _ = self.check_image(f"{tag} second", h, geometry, 2, levels, stored, coverage)
        _, covered, _, _ = self.job_views(h, geometry)
        untouched = [p for p in range(ncb) if not covered[p]]
        kept = all(nibble(second, p) == nibble(first, p) for p in untouched)
        self.expect(len(untouched) > 0 and kept,
                    f"{tag} second: {len(untouched)} untouched positions keep their codes")
        m.job_close(h)

    def header_rules(self, rng):
        m = self.model
        geometry = (2, 16, 800, 0)
        levels = REVIEW_LEVELS
        reject = 1 << sk_model.FL_HDR_REJECT | 1 << sk_model.FL_ZERO_OLD

        # format change both ways, and a changed table
        for first, second, first_levels, second_levels, name in (
                (0, 1, None, levels, "byte to 4-bit"),
                (1, 0, levels, None, "4-bit to byte"),
                (1, 1, levels, (1, 4, 7, 11, 16, 22, 31), "changed levels")):
            m.sb_forget(ADDRESS)
            h, _ = self.send(rng, 1, 0, 400, 1, first, first_levels, geometry)
            m.job_close(h)
            h, status = self.send(rng, 2, 2, 400, 0, second, second_levels, geometry)
            self.expect(status & reject == reject, f"{name}: HDR_REJECT and ZERO_OLD")
            new, _, combined, _ = self.job_views(h, geometry)
            self.expect(np.array_equal(combined, np.clip(new, -31, 31)), f"{name}: old taken as 0")
            m.job_close(h)

        # byte-format level bits are ignored and written as 0
        m.sb_forget(ADDRESS)
        h, _ = self.send(rng, 1, 0, 400, 1, 0, levels, geometry)
        image = m.sb_image(h)
        m.job_close(h)
        h, status = self.send(rng, 2, 2, 400, 0, 0, (3, 5, 9, 1, 0, 0, 2), geometry)
        self.expect(status & reject == 0 and m.job_valid(h) == 1, "byte format with levels: usable")
        self.expect(not image[25:32].any() and not (image[2] & 0x10),
                    "byte format with levels: header level and format bits 0")
        span = m.job_sb_bytes(h)
        self.expect(span == 32 * (1 + 800 // 32), f"byte format image of {span} bytes")
        m.job_close(h)

        # an invalid table leaves the buffer untouched
        before = m.sb_store(ADDRESS, 32 + 800)
        for broken in ((0, 2, 4, 7, 11, 16, 22), (2, 2, 4, 7, 11, 16, 22), (2, 4, 7, 11, 16, 22, 21)):
            h, status = self.send(rng, 3, 0, 400, 1, 1, broken, geometry)
            ok = status == sk_model.INVALID and m.job_valid(h) == 0
            ok = ok and m.job_sb_mode(h) == sk_model.SB_UNTOUCHED
            self.expect(ok and np.array_equal(m.sb_store(ADDRESS, 32 + 800), before),
                        f"levels {broken}: INVALID, buffer untouched")
            m.job_close(h)

        # read-error restart: APP bank holds the new values, the buffer their codes
        m.sb_forget(ADDRESS)
        h, _ = self.send(rng, 1, 0, 1000, 1, 1, levels, geometry)
        m.job_close(h)
        h, status = self.send(rng, 2, 2, 400, 0, 1, levels, geometry, read_error=1)
        flags = 1 << sk_model.FL_READ_ERROR | 1 << sk_model.FL_ZERO_OLD
        self.expect(status & (flags | reject) == flags, f"read error: flags {status:#x}")
        self.check_image("read error", h, geometry, 2, levels, np.zeros(800, dtype=int),
                         np.zeros(68, dtype=bool), zero_old=1)
        self.expect(m.quantize(5, levels) == 2 and m.dequantize(2, levels) == 4,
                    "read error: the code of +5 stands for +4")
        m.job_close(h)

        # a header write error keeps the old codes under a flagged header
        m.sb_forget(ADDRESS)
        h, _ = self.send(rng, 1, 0, 1000, 1, 1, levels, geometry)
        old = m.sb_image(h)
        m.job_close(h)
        h, status = self.send(rng, 2, 2, 400, 0, 1, levels, geometry,
                              write_error=sk_model.WERR_HEADER)
        image = m.sb_image(h)
        self.expect(np.array_equal(image[32:], old[32:]) and image[2] & 0x14 == 0x14,
                    "header write error: old codes kept, write_error and format set")
        m.job_close(h)
        h, status = self.send(rng, 3, 3, 400, 0, 1, levels, geometry)
        self.expect(status & reject == reject, "header write error: next job rejects the header")
        m.job_close(h)

        # a nibble 0x8 reads as 0 and an uncovered one is written back as 0
        m.sb_forget(ADDRESS)
        h, _ = self.send(rng, 1, 0, 1600, 1, 1, levels, geometry)
        m.job_close(h)
        for p in range(0, 800, 2):
            m.sb_set(ADDRESS, 32 + p // 2, 0x88)
        h, status = self.send(rng, 2, 2, 200, 0, 1, levels, geometry)
        new, covered, combined, _ = self.job_views(h, geometry)
        image = m.sb_image(h)
        ok = np.array_equal(combined, np.clip(new, -31, 31))
        ok = ok and all(nibble(image, p) == 0 for p in range(800) if not covered[p])
        self.expect(status & reject == 0 and ok, "code (1, 0) reads as 0 and is written back as 0")
        m.job_close(h)

        # a 4-bit job leaves the beats past its own span as a byte-format job left them
        m.sb_forget(ADDRESS)
        h, _ = self.send(rng, 1, 0, 1600, 1, 0, None, geometry)
        byte_image = m.sb_image(h)
        m.job_close(h)
        h, _ = self.send(rng, 2, 0, 400, 1, 1, levels, geometry)
        span = m.job_sb_bytes(h)
        store = m.sb_store(ADDRESS, len(byte_image))
        self.expect(span == 32 + 32 * 13 and np.array_equal(store[span:], byte_image[span:]),
                    "beats past the 4-bit span keep the byte-format data")
        m.job_close(h)

        # flush of a 4-bit new-data job
        for outcome, name in ((sk_model.PKT_NONE, "NO_DATA"), (sk_model.PKT_LENGTH, "LENGTH_ERROR")):
            m.sb_forget(ADDRESS)
            h, status = self.send(rng, 4, 0, 400, 1, 1, levels, geometry, packet=outcome)
            image = m.sb_image(h)
            header = expected_header(2, 16, 800, 0, 4, np.zeros(68, dtype=bool), levels, pending=1)
            ok = m.job_sb_mode(h) == sk_model.SB_FLUSHED and len(image) == 32
            self.expect(ok and np.array_equal(image, header),
                        f"flush after {name}: pending header with format and levels")
            m.job_close(h)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--tables", type=int, default=3000, help="random valid level tables")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    check = Checker(sk_model.Model())
    tables = FIXED_TABLES + [random_table(rng) for _ in range(args.tables)]
    check.quantizer(tables)
    check.worked_codes()
    check.idempotence(tables)
    check.table_rule(rng)

    # odd and even walk-beat counts, fillers and limited buffers
    for geometry, levels in (((2, 16, 800, 0), REVIEW_LEVELS),
                             ((2, 16, 777, 8), (1, 2, 3, 4, 5, 6, 7)),
                             ((2, 2, 41, 3), (25, 26, 27, 28, 29, 30, 31)),
                             ((1, 32, 2048, 40), random_table(rng)),
                             ((1, 7, 462, 0), random_table(rng))):
        check.harq_process(rng, geometry, levels)
    check.header_rules(rng)

    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
