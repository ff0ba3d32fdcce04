#!/usr/bin/env python3
# =============================================================================
# gen_tb_cases.py : transport-block test inputs from py3gpp
# =============================================================================
#
# Builds transport blocks over random payloads with py3gpp (nrTBS, nrCRCEncode,
# nrCodeBlockSegmentLDPC), encodes and rate-matches every codeblock as
# gen_cases.py does, and writes them to tb_cases.hex for the top-level
# testbench: per TB a header of 16 words, the TB bit sequence (payload and TB
# CRC, 32 bits a word, first bit in bit 0), the LLRs of each codeblock (4
# a word, first in bits 7:0) and, for the product group, the payload as a
# host holds it (bytes of 8 bits, first bit the most significant, 4 bytes a
# word, first in bits 7:0). Every codeblock is decoded with the model to
# confirm that it gives its block, or fails where the case means it to. With
# --check the file is only compared with the generator.

import argparse
import contextlib
import os
import sys

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo, getZlist, nrDLSCHInfo
from py3gpp.nrTBS import nrTBS

# py3gpp's package namespace shadows the module with its function
segment_module = sys.modules["py3gpp.nrCodeBlockSegmentLDPC"]

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import gen_cases  # noqa: E402
from gen_cases import KB, NCOL, awgn_llr, encode, quantize, rate_match  # noqa: E402

OUTPUT = os.path.join(HERE, "tb_cases.hex")
FILE_MAGIC = 0x534B5442
HEADER_WORDS = 16

# descriptor crc_type codes
CRC24A, CRC24B, CRC16 = 1, 2, 3
CRC_NAME = {CRC24A: "24A", CRC24B: "24B", CRC16: "16"}
CRC_LEN = {CRC24A: 24, CRC24B: 24, CRC16: 16}

# groups the testbench selects by
GROUPS = {
    "single": 1,
    "multi": 2,
    "lengths": 3,
    "positions": 4,
    "fail": 5,
    "general": 6,
    "pair": 7,
    "long": 8,
    "smallest": 9,
    "product": 10,
}

MODULATION_QM = {"QPSK": 2, "16QAM": 4, "64QAM": 6, "256QAM": 8}

# -----------------------------------------------------------------------------
# Case list
# -----------------------------------------------------------------------------
# Single codeblocks take their size from nrTBS and their segmentation from
# py3gpp as it stands. Larger counts at the layout build's lifting sizes are
# out of reach of the 3GPP codeblock limit (8,448 and 3,840 bits), so those
# TBs are segmented by nrCodeBlockSegmentLDPC with the count and lifting size
# given here, and sized by the rule of 3GPP TS 38.214, section 5.1.3.2, that
# A + 24 is a multiple of 8 C.
#   group, bg, C, zc, F (None = py3gpp's), nrTBS arguments, TB CRC, qm, E
#   factor, Es/N0 dB, altered payload
SINGLE = [
    ("single", 2, 1, None, None, ("QPSK", 1, 1, 144, 0.5), CRC16, 2, 2.0, 6.0, False),
    ("single", 1, 1, None, None, ("16QAM", 1, 1, 144, 0.6), CRC16, 2, 2.0, 6.0, False),
    ("single", 1, 1, None, None, ("QPSK", 1, 2, 144, 0.7), CRC24A, 4, 2.0, 9.0, False),
    ("single", 2, 1, None, None, ("QPSK", 1, 1, 120, 0.4), CRC24A, 2, 2.0, 6.0, False),
]


def scaled(group, bg, count, zc, filler, qm=2, factor=2.0, snr=6.0, altered=False):
    return (group, bg, count, zc, filler, None, CRC24A, qm, factor, snr, altered)


MULTI = [
    scaled("multi", 2, 2, 16, 0),
    scaled("multi", 1, 3, 8, 0, qm=4, snr=9.0),
    scaled("multi", 2, 4, 20, 0),
    scaled("multi", 1, 5, 12, 0),
    scaled("multi", 2, 6, 24, 0, qm=4, snr=9.0),
    scaled("multi", 2, 7, 10, 4),
    scaled("multi", 1, 8, 4, 0),
]

# share lengths of 37 to 30 bytes, so every length modulo 8 occurs
LENGTHS = [scaled("lengths", 2, 3, 32, f) for f in (0, 8, 16, 24, 32)]

# parts of 41 to 34 bytes: the TB CRC ends at every byte of a beat
POSITIONS = [scaled("positions", 1, 2, 16, f) for f in range(0, 64, 8)]

FAIL = [
    scaled("fail", 2, 3, 16, 0, altered=True),
    scaled("fail", 1, 2, 8, 0, altered=True),
]

# general 0 and 1 share C and K', general 2 differs only in K'
GENERAL = [
    scaled("general", 2, 3, 16, 0),
    scaled("general", 2, 3, 16, 0),
    scaled("general", 2, 3, 16, 8),
    scaled("general", 1, 4, 8, 0),
    scaled("general", 2, 4, 12, 0),
    scaled("general", 1, 3, 10, 4),
    scaled("general", 2, 2, 20, 0),
    scaled("general", 1, 3, 6, 4),
]

# half jobs of the layout build whose E covers the whole buffer
PAIR = [
    ("pair", 1, 4, 16, 0, None, CRC24A, 2, "full", 6.0, False),
    ("pair", 1, 4, 16, 0, None, CRC24A, 2, "full", 6.0, False),
]

LONG = [scaled("long", 2, 12, 8, 0)]

# the most codeblocks a descriptor can name, at the smallest valid part
SMALLEST = [scaled("smallest", 2, 255, 6, 4, factor=2.2, snr=7.0)]

# 384-lane build. The first two TBs take A, the graph, C, Zc and F from
# py3gpp (nrTBS, nrDLSCHInfo) and E from their allocation, whose symbols
# divide evenly among the codeblocks. Each codeblock gets its own Es/N0, so
# that every codeblock of a TB stops at another iteration, and the lost
# codeblocks are drowned. The third holds half jobs for pairs, which 3GPP
# segmentation never gives for C > 1, so it is segmented like the layout
# build's TBs at Zc 192.
#   group, bg, C, zc, F, nrTBS arguments, TB CRC, qm, E, Es/N0 dB of each
#   codeblock, altered payload, lost codeblocks
PRODUCT = [
    ("product", 1, 4, None, None, ("16QAM", 1, 110, 144, 0.5), CRC24A, 4, "allocation",
     (5.5, 3.0, 7.0, 2.5), False, ()),
    ("product", 2, 3, None, None, ("16QAM", 1, 74, 144, 0.18), CRC24A, 4, "allocation",
     (3.0, -6.0, -1.5), False, (1,)),
    ("product", 1, 4, 192, 0, None, CRC24A, 6, 6336, (4.5, 7.0, 5.5, 4.5), False, ()),
]

CASES = (SINGLE + MULTI + LENGTHS + POSITIONS + FAIL + GENERAL + PAIR + LONG + SMALLEST
         + PRODUCT)


# -----------------------------------------------------------------------------
# Segmentation
# -----------------------------------------------------------------------------
@contextlib.contextmanager
def fixed_segmentation(count, bg, zc, filler):
    """nrCodeBlockSegmentLDPC with a given count and lifting size."""
    original = segment_module.getCBSInfo

    def info(length, bgn):
        k = KB[bg] * zc
        kd = k - filler
        crc = 24 if count > 1 else 0
        if (length + count * crc) != count * kd:
            raise ValueError(f"B = {length} does not fill {count} codeblocks of K' = {kd}")
        return {"C": count, "CBZ": kd - crc, "Lcb": crc, "F": filler, "K": k, "Zc": zc,
                "Z": getZlist()}

    segment_module.getCBSInfo = info
    try:
        yield
    finally:
        segment_module.getCBSInfo = original


def build_tb(rng, spec):
    group, bg, count, zc, filler, tbs_args, tb_crc, qm, factor, snr, altered = spec[:11]
    lost = spec[11] if len(spec) > 11 else ()
    if tbs_args is not None:
        size = int(nrTBS(*tbs_args))
        payload = rng.integers(0, 2, size)
        b = nrCRCEncode(payload.reshape(-1, 1), CRC_NAME[tb_crc])[:, 0]
        info = getCBSInfo(len(b), bg)
        if info["C"] != count:
            raise ValueError(f"nrTBS size {size} gives {info['C']} codeblocks")
        if group == "product":
            # graph, count and lifting size as the shared-channel rules choose them
            chosen = nrDLSCHInfo(size, tbs_args[4])
            if (chosen["BGN"], chosen["C"], chosen["Zc"]) != (bg, count, info["Zc"]):
                raise ValueError(f"nrTBS size {size} gives BG{chosen['BGN']} C {chosen['C']}")
            factor = allocation_e(tbs_args, count)
        zc, filler = int(info["Zc"]), int(info["F"])
        blocks = nrCodeBlockSegmentLDPC(b, bg)
    else:
        kprime = KB[bg] * zc - filler
        size = count * (kprime - 24) - 24
        payload = rng.integers(0, 2, size)
        b = nrCRCEncode(payload.reshape(-1, 1), CRC_NAME[tb_crc])[:, 0]
        if altered:
            # TB CRC kept, payload changed, codeblock CRCs formed afresh
            payload = payload.copy()
            payload[(kprime - 24) + 5] ^= 1
            b = np.concatenate([payload, b[size:]])
        with fixed_segmentation(count, bg, zc, filler):
            blocks = nrCodeBlockSegmentLDPC(b, bg)
    return (group, bg, count, zc, filler, tb_crc, qm, factor, snr, altered, payload, b, blocks,
            lost)


def allocation_e(tbs_args, count):
    """E of every codeblock of the allocation, which must divide evenly."""
    modulation, layers, prbs, res, rate = tbs_args
    qm = MODULATION_QM[modulation]
    symbols = prbs * res * layers
    if symbols % count:
        raise ValueError(f"{symbols} symbols do not divide among {count} codeblocks")
    return qm * layers * (symbols // count)


# -----------------------------------------------------------------------------
# Checks of the built TB
# -----------------------------------------------------------------------------
def crc_remainder(bits, name):
    return int(np.any(nrCRCEncode(np.asarray(bits).reshape(-1, 1), name)[len(bits):, 0]))


def check_tb(tb):
    group, bg, count, zc, filler, tb_crc, qm, factor, snr, altered, payload, b, blocks, lost = tb
    k = KB[bg] * zc
    kprime = k - filler
    cb_crc = 24 if count > 1 else 0
    tb_len = 24 if count > 1 else CRC_LEN[tb_crc]
    part = kprime - cb_crc
    problems = []
    if blocks.shape != (k, count):
        problems.append(f"blocks {blocks.shape}, expected ({k}, {count})")
    if np.any(blocks[kprime:] != -1) or np.any(blocks[:kprime] < 0):
        problems.append("filler positions")
    if part % 8 or part - tb_len < 8:
        problems.append(f"part of {part} bits")
    parts = np.concatenate([blocks[:part, r] for r in range(count)])
    if not np.array_equal(parts, b):
        problems.append("parts differ from the TB bit sequence")
    if not np.array_equal(parts[:len(payload)], payload) or len(parts) - len(payload) != tb_len:
        problems.append("payload and TB CRC do not fill the parts")
    if count > 1:
        for r in range(count):
            if crc_remainder(blocks[:kprime, r], "24B"):
                problems.append(f"codeblock {r} CRC24B")
    if crc_remainder(b, "24A" if count > 1 else CRC_NAME[tb_crc]) != int(altered):
        problems.append("TB CRC result")
    return problems


# -----------------------------------------------------------------------------
# Codeblocks through the encoder, rate matching and channel
# -----------------------------------------------------------------------------
def length_e(factor, bg, zc, qm):
    n = NCOL[bg] * zc
    if isinstance(factor, int):
        if factor % qm or factor > 32768:
            raise ValueError(f"E of {factor} at Qm {qm}")
        return factor
    if factor == "full":
        target = n + n // 8
        e = 24 * ((target + 23) // 24)
    else:
        e = qm * int(np.ceil(factor * KB[bg] * zc / qm))
    return min(e, 4096)


def codeblock_llrs(tb, seed):
    group, bg, count, zc, filler, tb_crc, qm, factor, snr, altered, payload, b, blocks, lost = tb
    n = NCOL[bg] * zc
    e = length_e(factor, bg, zc, qm)
    noise = np.random.default_rng(seed)
    llrs = []
    for r in range(count):
        block = blocks[:, r].astype(int)
        codeword = encode(bg, zc, block)
        f = rate_match(codeword, bg, zc, e, 0, qm, n, block)
        llrs.append(quantize(awgn_llr(noise, f, snr[r] if isinstance(snr, tuple) else snr), 0.5))
    return e, llrs


def decode_check(model, tb, e, llrs):
    """Every codeblock decodes to its block with the model, CRC passing, but
    the lost ones, whose CRC fails. Returns the problems found."""
    group, bg, count, zc, filler, tb_crc, qm, factor, snr, altered, payload, b, blocks, lost = tb
    kprime = KB[bg] * zc - filler
    crc_type = CRC24B if count > 1 else tb_crc
    problems = []
    iterations = []
    parts = []
    for r in range(count):
        h = model.open_job(bg=bg, zc=zc, qm=qm, e=e, filler=filler, crc_type=crc_type,
                           llr_scale=16, max_iter=8, et_enable=1)
        model.set_llr(h, llrs[r])
        model.job_prepare(h)
        status = model.job_finish(h, 0, 0)
        bits = model.out_bits(h)
        decoded = (status & 0x1F) == 0 and np.array_equal(bits, blocks[:kprime, r])
        if r in lost:
            if (status & 0x1F) != 0x10:
                problems.append(f"codeblock {r} meant to fail has status {status:04x}")
        elif not decoded:
            problems.append(f"codeblock {r} not decoded")
        iterations.append(model.job_iters(h))
        parts.append(bits[:kprime - (24 if count > 1 else 0)])
        model.job_close(h)
    if group == "product":
        # every codeblock that decodes stops at an iteration of its own
        kept = [iterations[r] for r in range(count) if r not in lost]
        if len(set(kept)) != len(kept):
            problems.append(f"iterations {iterations} repeat")
        if lost and not crc_remainder(np.concatenate(parts), "24A"):
            problems.append("TB CRC over the decoded parts passes")
    return problems, iterations


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------
def pack_bits(bits):
    words = []
    for w in range((len(bits) + 31) // 32):
        value = 0
        for i, bit in enumerate(bits[32 * w:32 * w + 32]):
            value |= int(bit) << i
        words.append(value)
    return words


def pack_bytes(values):
    words = []
    for w in range((len(values) + 3) // 4):
        value = 0
        for i, v in enumerate(values[4 * w:4 * w + 4]):
            value |= (int(v) & 0xFF) << (8 * i)
        words.append(value)
    return words


def tb_words(tb, e, llrs):
    group, bg, count, zc, filler, tb_crc, qm, factor, snr, altered, payload, b, blocks, lost = tb
    payload_words = pack_bits(b)
    llr_words = [pack_bytes(v) for v in llrs]
    host_words = pack_bytes(np.packbits(payload)) if group == "product" else []
    header = [GROUPS[group], bg, zc, filler, CRC24B if count > 1 else tb_crc, count,
              KB[bg] * zc - filler, len(payload), qm, e, 16, int(altered), len(payload_words),
              len(llr_words[0]), 24 if count > 1 else CRC_LEN[tb_crc], len(host_words)]
    words = header + payload_words
    for block in llr_words:
        words += block
    return words + host_words


def generate(model):
    rng = np.random.default_rng(3824)
    bodies = []
    notes = []
    problems = 0
    for index, spec in enumerate(CASES):
        tb = build_tb(rng, spec)
        found = check_tb(tb)
        for text in found:
            print(f"FAIL case {index}: {text}")
        problems += len(found)
        e, llrs = codeblock_llrs(tb, 1000 + index)
        iterations = []
        if model is not None:
            found, iterations = decode_check(model, tb, e, llrs)
            for text in found:
                print(f"FAIL case {index}: {text}")
            problems += len(found)
        bodies.append(tb_words(tb, e, llrs))
        group, bg, count, zc, filler = tb[:5]
        note = (f"// {index:3d} {group:9s} BG{bg} Zc {zc:3d} F {filler:3d} C {count:3d} "
                f"A {len(tb[10]):5d}{' altered' if tb[9] else ''}")
        if group == "product":
            note += f" E {e}" + "".join(f" lost {r}" for r in tb[13])
            if iterations:
                print(f"case {index}: iterations {' '.join(str(i) for i in iterations)}")
        notes.append(note)
    offsets = []
    position = 2 + len(bodies)
    for body in bodies:
        offsets.append(position)
        position += len(body)
    words = [FILE_MAGIC, len(bodies)] + offsets
    for body in bodies:
        words += body
    text = ("// Generated by dv/tests/cases/gen_tb_cases.py from py3gpp; do not edit.\n"
            + "\n".join(notes) + "\n" + "\n".join(f"{w:08x}" for w in words) + "\n")
    return text, problems, len(words)


def main():
    parser = argparse.ArgumentParser(description="transport-block test inputs")
    parser.add_argument("--check", action="store_true", help="compare the file, write nothing")
    parser.add_argument("--no-model", action="store_true", help="skip the model decode check")
    args = parser.parse_args()

    model = None
    if not args.no_model:
        model = gen_cases.sk_model.Model()
        model.load_offsets(0, gen_cases.sk_model.uniform_image(0))
    text, problems, count = generate(model)
    if args.check:
        if not os.path.exists(OUTPUT) or open(OUTPUT).read() != text:
            print(f"FAIL {OUTPUT} differs from the generator")
            problems += 1
    else:
        with open(OUTPUT, "w") as handle:
            handle.write(text)
    print(f"{len(CASES)} transport blocks, {count} words, {problems} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
