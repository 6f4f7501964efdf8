#!/usr/bin/env python3
"""Gather reference and test-vector writer, from the specification and TS 38.211."""

import argparse
import os
import random

import numpy as np
import py3gpp

NPRB = 275
ROWS = 1024
BUFS = 4
REG_LLRS = 18
SIZE_CODE = {2: 0, 3: 1, 6: 2}


def set_bits(mask):
    return [g for g in range(45) if (mask >> g) & 1]


def candidate_regs(cs, cce, al):
    """(symbol, CORESET RB) of every REG of the candidate, in PDCCH order."""
    n_rb = 6 * len(set_bits(cs["bitmap"]))
    d = cs["dur"]
    n_reg = n_rb * d
    b = cs["b"] if cs["ilv"] else 6
    nb = n_reg // b
    bundles = set()
    for j in range(cce, cce + al):
        for k in range(6 // b):
            x = 6 * j // b + k
            if cs["ilv"]:
                r_rows = cs["r"]
                c_cols = n_reg // (b * r_rows)
                c, r = divmod(x, r_rows)
                f = (r * c_cols + c + cs["shift"]) % nb
            else:
                f = x
            bundles.add(f)
    w = b // d
    order = []
    for sym in range(d):
        rbs = sorted(i * w + t for i in bundles for t in range(w))
        order += [(sym, rb) for rb in rbs]
    return order


def prb_of(cs, rb):
    groups = set_bits(cs["bitmap"])
    return cs["offset"] + 6 * groups[rb // 6] + rb % 6


def gold(c_init, length):
    return np.array(py3gpp.nrPRBS(c_init, length), dtype=int) & 1


def random_coreset(rng, ilv=None, b=None, r=None, dur=None, bitmap=None, offset=None):
    while True:
        d = dur if dur is not None else rng.choice([1, 2, 3])
        il = ilv if ilv is not None else rng.random() < 0.6
        if bitmap is None:
            ngroups = rng.randint(1, 45)
            bm = 0
            for g in rng.sample(range(45), ngroups):
                bm |= 1 << g
        else:
            bm = bitmap
        off = offset if offset is not None else rng.randint(0, 5)
        top = max(set_bits(bm))
        if off + 6 * top + 5 > 274:
            if bitmap is not None:
                raise ValueError("bitmap past PRB 274")
            continue
        bb = b if b is not None else rng.choice([2, 6] if d < 3 else [3, 6])
        rr = r if r is not None else rng.choice([2, 3, 6])
        n_reg = 6 * len(set_bits(bm)) * d
        if il:
            if d < 3 and bb not in (2, 6):
                continue
            if d == 3 and bb not in (3, 6):
                continue
            if n_reg % (bb * rr):
                if b is not None and r is not None and dur is not None and bitmap is not None:
                    raise ValueError("interleaver not integral")
                continue
        bsize = bb if il else 6
        nb = n_reg // bsize
        shift = rng.randint(0, 274) % nb
        return dict(bitmap=bm, offset=off, dur=d, ilv=il, b=bb, r=rr, shift=shift,
                    nb=nb, cols=(n_reg // (bb * rr)) if il else 0, n_cce=n_reg // 6)


def geom_word(cs, nid, crnti, win_sym):
    w = cs["bitmap"]
    w |= cs["offset"] << 45
    w |= cs["dur"] << 54
    w |= int(cs["ilv"]) << 56
    w |= SIZE_CODE[cs["b"]] << 57
    w |= SIZE_CODE[cs["r"]] << 59
    w |= cs["shift"] << 61
    w |= cs["nb"] << 70
    w |= cs["cols"] << 79
    w |= nid << 88
    w |= crnti << 104
    w |= win_sym << 120
    return w


def desc_word(first_sym, cce, al_code, k, scr):
    d = 0
    d |= first_sym << 2
    d |= (first_sym) << 6
    d |= cce << 10
    d |= al_code << 18
    d |= k << 21
    d |= int(scr) << 33
    return d


class Case:
    def __init__(self, rng, unwritten=0.0):
        self.rng = rng
        gen = np.random.default_rng(rng.randint(0, 2 ** 31))
        self.llr = gen.integers(-32, 32, size=(BUFS, ROWS, REG_LLRS))
        self.written = (gen.random(size=(BUFS, ROWS)) >= unwritten).astype(int)
        self.jobs = []
        self.beats = []
        self.releases = []
        self.reads = 0

    def add_job(self, cs, al_code, cce=None, scr=None, buf_valid=True, last=None,
                win_sym=None, first_sym=None):
        rng = self.rng
        al = 1 << al_code
        if cce is None:
            cce = al * rng.randint(0, cs["n_cce"] // al - 1)
        if win_sym is None:
            win_sym = rng.randint(0, 11)
        if first_sym is None:
            first_sym = win_sym + rng.randint(0, 3 - cs["dur"])
        nid = rng.randint(0, 65535)
        crnti = rng.randint(0, 65535)
        scr = rng.random() < 0.5 if scr is None else scr
        k = rng.randint(36, min(164, 108 * al))
        buf = rng.randint(0, 3)
        seq = len(self.jobs) & 0xFF
        last = rng.random() < 0.3 if last is None else last
        e = []
        for sym, rb in candidate_regs(cs, cce, al):
            row = (first_sym + sym - win_sym) * NPRB + prb_of(cs, rb)
            if buf_valid and self.written[buf][row]:
                e += list(self.llr[buf][row])
            else:
                e += [0] * REG_LLRS
        assert len(e) == 108 * al
        n_rnti = crnti if scr else 0
        c_init = (n_rnti * 2 ** 16 + nid) % 2 ** 31
        c = gold(c_init, len(e))
        out = [int(-max(v, -31) if ci else max(v, -31)) for v, ci in zip(e, c)]
        if buf_valid:
            self.reads += 6 * al
            if last:
                self.releases.append(buf)
        desc = desc_word(first_sym, cce, al_code, k, scr)
        geom = geom_word(cs, nid, crnti, win_sym)
        self.jobs.append((desc, geom, int(buf_valid), buf, seq, int(last)))
        nbeats = (len(out) + 15) // 16
        for i in range(nbeats):
            chunk = out[16 * i:16 * i + 16]
            self.beats.append(dict(first=i == 0, last=i == nbeats - 1, k=k, al=al_code,
                                   seq=seq, count=len(chunk), llr=chunk))

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "mem.hex"), "w") as f:
            for b in range(BUFS):
                for row in range(ROWS):
                    word = int(self.written[b][row]) << 108
                    for i, v in enumerate(self.llr[b][row]):
                        word |= (int(v) & 63) << (6 * i)
                    f.write(f"{word:028x}\n")
        with open(os.path.join(folder, "jobs.hex"), "w") as f:
            for desc, geom, bv, buf, seq, last in self.jobs:
                word = desc | geom << 64 | bv << 192 | buf << 193 | seq << 195 | last << 203
                f.write(f"{word:051x}\n")
        with open(os.path.join(folder, "beats.hex"), "w") as f:
            for bt in self.beats:
                word = 0
                for i, v in enumerate(bt["llr"]):
                    word |= (v & 63) << (6 * i)
                word |= bt["count"] << 96
                word |= bt["seq"] << 101
                word |= bt["al"] << 109
                word |= bt["k"] << 112
                word |= int(bt["last"]) << 120
                word |= int(bt["first"]) << 121
                f.write(f"{word:031x}\n")
        with open(os.path.join(folder, "rel.hex"), "w") as f:
            for b in self.releases:
                f.write(f"{b:x}\n")
        with open(os.path.join(folder, "counts.txt"), "w") as f:
            f.write(f"{len(self.jobs)} {len(self.beats)} {len(self.releases)} {self.reads}\n")


def build_tests(seed):
    tests = {}

    rng = random.Random(seed)
    case = Case(rng)
    for al_code in range(5):
        for dur in (1, 2, 3):
            cs = random_coreset(rng, ilv=False, dur=dur, bitmap=(1 << 45) - 1, offset=0)
            case.add_job(cs, al_code)
    tests["noninterleaved_every_al"] = case

    for b in (2, 3, 6):
        rng = random.Random(seed * 7 + b)
        case = Case(rng)
        for r in (2, 3, 6):
            for dur in ((1, 2) if b == 2 else (3,) if b == 3 else (1, 2, 3)):
                for al_code in range(5):
                    for _ in range(2):
                        try:
                            cs = random_coreset(rng, ilv=True, b=b, r=r, dur=dur)
                        except ValueError:
                            continue
                        if (1 << al_code) > cs["n_cce"]:
                            continue
                        case.add_job(cs, al_code)
        tests[f"interleaved_bundle_{b}"] = case

    rng = random.Random(seed + 11)
    case = Case(rng)
    for al_code in range(5):
        for ilv in (False, True):
            dur = 2 if al_code == 4 else 1
            cs = random_coreset(rng, ilv=ilv, b=6, r=2, dur=dur, bitmap=0xFF, offset=2)
            case.add_job(cs, al_code)
    for _ in range(10):
        bm = 0
        for g in rng.sample(range(44), 12):
            bm |= 1 << g
        cs = random_coreset(rng, bitmap=bm, offset=rng.randint(0, 5))
        for al_code in range(5):
            if (1 << al_code) <= cs["n_cce"]:
                case.add_job(cs, al_code)
    tests["offset_and_scattered_bitmap"] = case

    rng = random.Random(seed + 13)
    case = Case(rng, unwritten=0.4)
    for _ in range(12):
        cs = random_coreset(rng)
        al_code = rng.randint(0, 4)
        if (1 << al_code) <= cs["n_cce"]:
            case.add_job(cs, al_code)
    tests["rows_not_written"] = case

    rng = random.Random(seed + 17)
    case = Case(rng)
    for scr in (False, True, False, True):
        for al_code in (0, 2, 4):
            cs = random_coreset(rng, dur=1, bitmap=(1 << 45) - 1, offset=0)
            case.add_job(cs, al_code, scr=scr)
    tests["scrambling_with_and_without_rnti"] = case

    rng = random.Random(seed + 19)
    case = Case(rng)
    for i in range(16):
        cs = random_coreset(rng)
        al_code = rng.randint(0, 4)
        if (1 << al_code) <= cs["n_cce"]:
            case.add_job(cs, al_code, buf_valid=(i % 3 != 0), last=(i % 2 == 0))
    tests["no_buffer_and_release"] = case

    rng = random.Random(seed + 23)
    case = Case(rng, unwritten=0.1)
    for _ in range(60):
        cs = random_coreset(rng)
        al_code = rng.choice([0, 0, 1, 1, 2, 3, 4])
        if (1 << al_code) <= cs["n_cce"]:
            case.add_job(cs, al_code, buf_valid=rng.random() < 0.9)
    tests["random_mix"] = case

    for name, al_code, ilv in (("throughput_al16", 4, True), ("throughput_al1", 0, False)):
        rng = random.Random(seed + 29 + al_code)
        case = Case(rng)
        cs = random_coreset(rng, ilv=ilv, b=2, r=2, dur=2, bitmap=(1 << 45) - 1, offset=0)
        for _ in range(20):
            case.add_job(cs, al_code)
        tests[name] = case
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    tests = build_tests(args.seed)
    for name, case in tests.items():
        case.write(os.path.join(args.out, name))
    with open(os.path.join(args.out, "tests.txt"), "w") as f:
        f.write("\n".join(tests) + "\n")


if __name__ == "__main__":
    main()
