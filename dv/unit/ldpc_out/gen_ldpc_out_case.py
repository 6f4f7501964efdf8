#!/usr/bin/env python3
"""Write one kpd_ldpc_out test case: commands, hard-decision CBs, reports and expected output.

The CRCs of every CB and TB are made with py3gpp, and the expected bytes and
status beats are worked out here from the CB bits, never from the RTL.
"""

import argparse
import os
import random
import sys

import numpy as np
import py3gpp

WORD = 128
SEQ_MOD = 16

KIND_CB = 0
KIND_DROP = 1
KIND_MISSING = 2

# command field positions, TS 38.212 sizes aside
OUTC = {"kind": (0, 2), "tag": (2, 8), "first": (10, 1), "last": (11, 1), "seq": (12, 4),
        "kprime": (16, 14), "cbs": (30, 9), "tbs": (39, 21), "crc24a": (60, 1),
        "stored_len": (61, 10)}
STATUS = {"tag": (0, 8), "tb_crc_fail": (8, 1), "desc_error": (9, 1), "missing": (10, 1),
          "short": (11, 1), "long": (12, 1), "read_error": (13, 1), "write_error": (14, 1),
          "decoded": (15, 1), "cbs": (16, 9), "cb_fails": (25, 9), "stored_len": (34, 10),
          "iterations": (44, 16)}


def pack(fields, layout):
    value = 0
    for name, field in fields.items():
        lsb, width = layout[name]
        assert 0 <= field < (1 << width), (name, field)
        value |= field << lsb
    return value


def segmentation(tbs, bg):
    """L, B, C and K' of TS 38.212, sections 5.1 and 5.2.2, or None when B' is not a multiple of C."""
    length = 24 if tbs > 3824 else 16
    b = tbs + length
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        return length, b, 1, b
    c = -(-b // (kcb - 24))
    b_prime = b + 24 * c
    if b_prime % c:
        return None
    return length, b, c, b_prime // c


def crc_bits(bits, poly):
    return [int(x) for x in py3gpp.nrCRCEncode(np.array(bits, dtype=int), poly)[:, 0]]


def crc_ok(bits, poly, length):
    return crc_bits(bits[:-length], poly)[-length:] == bits[-length:]


def make_job(rng, tbs, bg, damage):
    seg = segmentation(tbs, bg)
    assert seg is not None
    length, b_len, c, kprime = seg
    poly = "24A" if length == 24 else "16"
    a = [rng.randrange(2) for _ in range(tbs)]
    b = crc_bits(a, poly)
    assert len(b) == b_len
    if c == 1:
        cbs = [list(b)]
    else:
        piece = kprime - 24
        cbs = [crc_bits(b[i * piece:(i + 1) * piece], "24B") for i in range(c)]
    for kind in damage:
        r = rng.randrange(c)
        if kind == "tb":
            # a TB bit changes and its CB's CRC24B is made again, so only the TB CRC fails
            data_len = kprime - 24 if c > 1 else kprime
            pos = rng.randrange(data_len)
            cbs[r][pos] ^= 1
            if c > 1:
                cbs[r] = crc_bits(cbs[r][:data_len], "24B")
        elif kind == "cb" and c > 1:
            cbs[r][kprime - 1 - rng.randrange(24)] ^= 1
        elif kind == "both":
            cbs[r][rng.randrange(kprime)] ^= 1
    return {"tbs": tbs, "length": length, "poly": poly, "c": c, "kprime": kprime, "cbs": cbs}


def expected(job):
    """Bytes, CB failures and TB CRC result seen by a correct out unit."""
    c, kprime, length = job["c"], job["kprime"], job["length"]
    if c == 1:
        b = list(job["cbs"][0])
        fails = 0
    else:
        b = []
        fails = 0
        for cb in job["cbs"]:
            fails += 0 if crc_ok(cb, "24B", 24) else 1
            b += cb[:kprime - 24]
    tb_fail = 0 if crc_ok(b, job["poly"], length) else 1
    data = b[:job["tbs"]]
    octets = [sum(data[8 * k + i] << (7 - i) for i in range(8)) for k in range(len(data) // 8)]
    return octets, fails, tb_fail


def beats(octets, tag):
    out = []
    for start in range(0, len(octets), 16):
        chunk = octets[start:start + 16]
        tdata = sum(v << (8 * k) for k, v in enumerate(chunk))
        tkeep = (1 << len(chunk)) - 1
        tlast = 1 if start + 16 >= len(octets) else 0
        out.append((tlast << 152) | (tag << 144) | (tkeep << 128) | tdata)
    return out


def pick_tbs(rng, bg, low, high):
    while True:
        tbs = 8 * rng.randrange(max(3, low // 8), high // 8 + 1)
        if segmentation(tbs, bg) is not None:
            return tbs


def job_plan(rng, mode, jobs):
    """Kinds and sizes of the jobs, the directed ones first."""
    if mode == "perf":
        return [("cb", 8424, 1, []), ("cb", 8424, 1, []), ("cb", 53288, 1, []),
                ("cb", 8424, 1, [])]
    plan = [
        ("cb", 24, 2, []),                  # one word, CRC16
        ("cb", 3824, 1, []),                # largest CRC16 TB
        ("cb", 8424, 1, []),                # K' = 8448, CRC24A
        ("cb", 53288, 1, []),               # C = 7
        ("missing", 0, 0, []),
        ("cb", 5000, 1, ["tb"]),            # CRC24A, TB CRC fails
        ("drop", 0, 0, []),
        ("cb", 1000, 2, ["both"]),          # CRC16, TB CRC fails
        ("cb", 20496, 2, ["cb", "cb"]),     # BG2, CB CRC fails only
        ("cb", 30000, 1, ["tb"]),
        ("cb", 12000, 2, ["both", "cb"]),
        ("missing", 0, 0, []),
        ("missing", 0, 0, []),
        ("drop", 0, 0, []),
        ("cb", 40, 2, []),
    ]
    while len(plan) < jobs:
        roll = rng.random()
        if roll < 0.1:
            plan.append(("missing", 0, 0, []))
        elif roll < 0.2:
            plan.append(("drop", 0, 0, []))
        else:
            bg = rng.choice([1, 2])
            high = rng.choice([600, 3824, 9000, 30000])
            damage = rng.choice([[], [], [], ["tb"], ["cb"], ["both"], ["cb", "both"]])
            plan.append(("cb", pick_tbs(rng, bg, 24, high), bg, damage))
    return plan


def write_hex(path, values, digits):
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{value:0{digits}x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--mode", choices=["random", "perf"], default="random")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + (1 if args.mode == "perf" else 0))
    os.makedirs(args.out, exist_ok=True)

    cmds, cb_words, cb_info, rx, hq, tb, sts = [], [], [], [], [], [], []
    seq = 0
    for index, (kind, tbs, bg, damage) in enumerate(job_plan(rng, args.mode, args.jobs)):
        tag = (index * 37 + args.seed) & 0xFF
        stored_len = rng.randrange(1024)
        if kind == "missing":
            cmds.append(pack({"kind": KIND_MISSING, "tag": tag, "stored_len": stored_len}, OUTC))
            sts.append(pack({"tag": tag, "missing": 1, "stored_len": stored_len}, STATUS))
            continue
        if kind == "drop":
            cmds.append(pack({"kind": KIND_DROP, "tag": tag, "stored_len": stored_len}, OUTC))
            rx.append(0)
            sts.append(pack({"tag": tag, "desc_error": 1, "stored_len": stored_len}, STATUS))
            continue
        job = make_job(rng, tbs, bg, damage)
        octets, fails, tb_fail = expected(job)
        c, kprime = job["c"], job["kprime"]
        iterations = 0
        for r, cb in enumerate(job["cbs"]):
            cmds.append(pack({"kind": KIND_CB, "tag": tag, "first": int(r == 0),
                              "last": int(r == c - 1), "seq": seq % SEQ_MOD, "kprime": kprime,
                              "cbs": c, "tbs": tbs, "crc24a": int(job["length"] == 24),
                              "stored_len": stored_len}, OUTC))
            seq += 1
            iters = rng.randrange(1, 64)
            iterations += iters
            words = -(-kprime // WORD)
            # bits past K' are left random, as a core may leave them
            padded = cb + [rng.randrange(2) for _ in range(words * WORD - kprime)]
            cb_info.append((len(cb_words) << 16) | (words << 8) | iters)
            for w in range(words):
                cb_words.append(sum(bit << i for i, bit in enumerate(padded[w * WORD:(w + 1) * WORD])))
        short, long_ = (rng.random() < 0.15), (rng.random() < 0.15)
        read_error, write_error = (rng.random() < 0.15), (rng.random() < 0.15)
        rx.append((int(long_) << 1) | int(short))
        hq.append((int(write_error) << 1) | int(read_error))
        tb += beats(octets, tag)
        sts.append(pack({"tag": tag, "tb_crc_fail": tb_fail, "short": int(short),
                         "long": int(long_), "read_error": int(read_error),
                         "write_error": int(write_error), "decoded": 1, "cbs": c,
                         "cb_fails": fails, "stored_len": stored_len,
                         "iterations": iterations}, STATUS))

    write_hex(os.path.join(args.out, "cmds.hex"), cmds, 18)
    write_hex(os.path.join(args.out, "cb_words.hex"), cb_words, 32)
    write_hex(os.path.join(args.out, "cb_info.hex"), cb_info, 8)
    write_hex(os.path.join(args.out, "rx.hex"), rx, 1)
    write_hex(os.path.join(args.out, "hq.hex"), hq, 1)
    write_hex(os.path.join(args.out, "tb.hex"), tb, 39)
    write_hex(os.path.join(args.out, "sts.hex"), sts, 16)
    sizes = [len(cmds), len(cb_info), len(cb_words), len(rx), len(hq), len(tb), len(sts)]
    write_hex(os.path.join(args.out, "sizes.hex"), sizes, 8)
    print(f"case {args.mode} seed {args.seed}: {len(sts)} jobs, {len(cb_info)} CBs, "
          f"{len(tb)} beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
