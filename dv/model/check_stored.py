#!/usr/bin/env python3
# =============================================================================
# check_stored.py : model check of stored-buffer decode
# =============================================================================
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import sk_model  # noqa: E402

ADDRESS = 0x40000
RECOMMENDED = (1, 2, 3, 6, 10, 17, 31)
KB = {1: 22, 2: 10}
NO_BUFFER = 6
FLAG_MASK = 0xFFF0
BUFFER_FLAGS = 0x1700


class Checker:
    def __init__(self, model):
        self.model = model
        self.passed = 0
        self.failed = 0
        self.next_id = 1

    def expect(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", text)

    # -------------------------------------------------------------------------
    # Jobs
    # -------------------------------------------------------------------------
    def stream(self, rng, geometry, new_data, rv, e, sb_format=0, levels=None, **extra):
        bg, zc, ncb, filler = geometry
        m = self.model
        h = m.open_job(job_id=self.next_id, bg=bg, zc=zc, qm=2, e=e, rv=rv, ncb=ncb,
                       filler=filler, sb_addr=ADDRESS, new_data=new_data,
                       sb_format=sb_format, levels=levels, **extra)
        self.next_id += 1
        m.set_llr(h, rng.integers(-60, 61, e))
        m.job_prepare(h)
        m.job_finish(h, 0, 0)
        return h

    def stored(self, geometry, sb_format=0, levels=None, read_error=0, qm=3, e=0, **extra):
        """qm 3 and e 0 break the stream rules, which a stored job does not apply."""
        bg, zc, ncb, filler = geometry
        m = self.model
        h = m.open_job(job_id=self.next_id, bg=bg, zc=zc, qm=qm, e=e, rv=1, ncb=ncb,
                       filler=filler, sb_addr=ADDRESS, new_data=extra.pop("new_data", 0),
                       sb_format=sb_format, levels=levels, stored=1, **extra)
        self.next_id += 1
        if read_error:
            m.job_inject(h, read_error, 0)
        m.job_prepare(h)
        m.job_finish(h, 0, 0)
        return h

    def loads(self, h, geometry):
        bg, zc, ncb, filler = geometry
        m = self.model
        return np.array([m.job_app_load(h, c, lane) for c in range(2, 2 + (ncb + zc - 1) // zc)
                         for lane in range(zc)])

    def same_decode(self, a, b):
        m = self.model
        writes = m.job_writes(a)
        if writes != m.job_writes(b):
            return False
        for n in range(writes):
            for lane in range(0, 384, 7):
                if m.job_write_lane(a, n, lane) != m.job_write_lane(b, n, lane):
                    return False
        beats = m.job_out_beats(a)
        return beats == m.job_out_beats(b) and all(
            m.job_out_beat(a, i) == m.job_out_beat(b, i) for i in range(beats))

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def writer_repeat(self, rng, geometry, et_enable, et_layer):
        m = self.model
        tag = f"byte {geometry} et {et_enable}{et_layer}"
        m.sb_forget(ADDRESS)
        settings = dict(et_enable=et_enable, et_layer=et_layer, min_iter=1, max_iter=6)
        first = self.stream(rng, geometry, 1, 0, geometry[2] - geometry[3], **settings)
        writer = self.stream(rng, geometry, 0, 2, geometry[2] // 3, **settings)
        before = m.sb_store(ADDRESS, m.job_sb_bytes(writer))
        s = self.stored(geometry, **settings)
        self.expect(m.job_status(s) == m.job_status(writer) & ~BUFFER_FLAGS,
                    f"{tag}: status {m.job_status(s):#x}, writer {m.job_status(writer):#x}")
        for field in ("iters", "cap", "rows", "stop_pos", "cycles"):
            a = getattr(m, "job_" + field)(writer)
            b = getattr(m, "job_" + field)(s)
            self.expect(a == b, f"{tag}: {field} {b}, writer {a}")
        self.expect(np.array_equal(self.loads(s, geometry), self.loads(writer, geometry)),
                    f"{tag}: APP load equals the writer's")
        self.expect(self.same_decode(writer, s), f"{tag}: APP writes and packet equal")
        self.expect(m.job_sb_mode(s) == sk_model.SB_UNTOUCHED and m.job_sb_bytes(s) == 0,
                    f"{tag}: nothing written")
        self.expect(np.array_equal(m.sb_store(ADDRESS, len(before)), before),
                    f"{tag}: buffer unchanged")
        for h in (first, writer, s):
            m.job_close(h)

    def sb4_levels(self, rng, geometry):
        m = self.model
        bg, zc, ncb, filler = geometry
        m.sb_forget(ADDRESS)
        writer = self.stream(rng, geometry, 1, 0, 2 * ncb, 1, RECOMMENDED)
        s1 = self.stored(geometry, 1, RECOMMENDED)
        s2 = self.stored(geometry, 1, RECOMMENDED)
        table = (0,) + RECOMMENDED
        first_filler = KB[bg] * zc - 2 * zc - filler
        differ = 0
        ok = True
        for p in range(ncb):
            value = m.job_combined(writer, p)
            code = m.sb_quantize(value, *RECOMMENDED)
            level = table[code & 7] * (-1 if code & 8 else 1)
            want = 31 if first_filler <= p < first_filler + filler else level
            ok = ok and m.job_app_load(s1, 2 + p // zc, p % zc) == want
            differ += want != value
        self.expect(ok, f"4-bit {geometry}: stored job loads the levels, fillers +31")
        self.expect(differ > 0, f"4-bit {geometry}: a loaded value differs from the writer's")
        self.expect(self.same_decode(s1, s2) and m.job_status(s1) == m.job_status(s2),
                    f"4-bit {geometry}: two stored jobs agree")
        for h in (writer, s1, s2):
            m.job_close(h)

    def unusable(self, rng):
        m = self.model
        geometry = (2, 16, 800, 8)
        reject = 1 << sk_model.FL_HDR_REJECT
        read = 1 << sk_model.FL_READ_ERROR

        def outcome(h, flag, name):
            status = m.job_status(h)
            ok = status & 15 == NO_BUFFER and status & FLAG_MASK == flag
            ok = ok and m.job_rows(h) == 0 and m.job_writes(h) == 0 and m.job_out_beats(h) == 0
            ok = ok and m.job_sb_mode(h) == sk_model.SB_UNTOUCHED and m.job_cap(h) == 0
            self.expect(ok, f"{name}: NO_BUFFER {status:#x}")
            m.job_close(h)

        m.sb_forget(ADDRESS)
        outcome(self.stored(geometry), reject, "never written")
        writer = self.stream(rng, geometry, 1, 0, 600)
        m.job_close(writer)
        before = m.sb_store(ADDRESS, 32 + 800)
        for name, change in (("bg", dict(bg=1, zc=16, ncb=800)), ("zc", dict(zc=15, ncb=700)),
                             ("ncb", dict(ncb=799)), ("filler", dict(filler=7))):
            g = dict(zip(("bg", "zc", "ncb", "filler"), geometry))
            g.update(change)
            outcome(self.stored((g["bg"], g["zc"], g["ncb"], g["filler"])), reject, name)
        outcome(self.stored(geometry, 1, RECOMMENDED), reject, "4-bit on byte")
        outcome(self.stored(geometry, read_error=sk_model.RERR_HEADER), read, "header error")
        outcome(self.stored(geometry, read_error=sk_model.RERR_DATA), read, "data error")
        outcome(self.stored(geometry, 1, RECOMMENDED, read_error=sk_model.RERR_DATA), reject,
                "rejected before a data error")
        h = self.stored(geometry, new_data=1)
        self.expect(m.job_status(h) == sk_model.INVALID and m.job_sb_mode(h) == 0,
                    "stored with new_data: INVALID")
        m.job_close(h)
        h = self.stored(geometry, qm=2, e=400, ofs_bank=1)
        self.expect(m.job_status(h) == sk_model.BANK_INVALID and m.job_rows(h) > 0
                    and m.job_sb_mode(h) == 0, "stored, bank invalid: BANK_INVALID, rows R")
        m.job_close(h)
        self.expect(np.array_equal(m.sb_store(ADDRESS, 32 + 800), before),
                    "unusable cases: buffer unchanged")

        m.sb_forget(ADDRESS)
        writer = self.stream(rng, geometry, 1, 0, 600, 1, RECOMMENDED)
        m.job_close(writer)
        outcome(self.stored(geometry), reject, "byte on 4-bit")
        other = (1, 2, 3, 6, 10, 17, 30)
        outcome(self.stored(geometry, 1, other), reject, "other levels")

        # pending header of a flush
        h = m.open_job(job_id=99, bg=2, zc=16, qm=2, e=400, ncb=800, filler=8, sb_addr=ADDRESS,
                       new_data=1)
        m.job_packet(h, sk_model.PKT_NONE)
        m.job_prepare(h)
        m.job_close(h)
        outcome(self.stored(geometry), reject, "pending header")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    model = sk_model.Model()
    check = Checker(model)
    model.load_offsets(0, bytes([0x11] * (sk_model.FORMAT_0_BYTES - 22)) + bytes(22))
    for geometry in ((2, 16, 800, 0), (1, 8, 528, 16), (2, 7, 300, 5)):
        for et_enable, et_layer in ((0, 0), (1, 0), (1, 1)):
            check.writer_repeat(rng, geometry, et_enable, et_layer)
    for geometry in ((2, 16, 800, 0), (1, 8, 528, 16)):
        check.sb4_levels(rng, geometry)
    check.unusable(rng)

    print(f"{check.passed} passed, {check.failed} failed")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
