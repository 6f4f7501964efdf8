#!/usr/bin/env python3
"""CB buffer images, CB parameters and the model's results for the kpd_ldpc_core model testbench."""

import argparse
import math
import os
import subprocess
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import getZlist
from py3gpp.nrLDPCEncode import _check_cw, _load_basegraph

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "ldpc", "scripts"))

from gen_ldpc_case import encode_blocks, lifting_index  # noqa: E402

SIZES = [int(z) for z in getZlist()]
SYSTEMATIC = {1: 22, 2: 10}
CODE_COLUMNS = {1: 66, 2: 50}
ROWS = {1: 46, 2: 42}
RV_STARTS = {1: [0, 17, 33, 56], 2: [0, 13, 25, 43]}
LLR_MAX = 127
WORD_LLRS = 32
HD_BITS = 128

# long holds end this many cycles after the next CB's last load, per circulant and iteration
HOLD_PER_CIRCULANT = 2
HOLD_MARGIN = 1500

# the watchdog allows this many cycles per circulant and iteration, per column loaded, and more
LIMIT_PER_CIRCULANT = 8
LIMIT_PER_COLUMN = 16
LIMIT_MARGIN = 5000


def ceil_div(a, b):
    return -(-a // b)


def previous_size(zc):
    index = SIZES.index(zc)
    return SIZES[index - 1] if index else 0


def rows_for(bg, zc, kp, filler, ncbc, lc):
    q = min(WORD_LLRS * lc, ncbc) - 1
    p = q if q < kp - 2 * zc else q + filler
    last = p // zc + 2
    return min(ROWS[bg], max(4, last - SYSTEMATIC[bg] + 1))


def degrees(bg, ils):
    graph = _load_basegraph(ils, bg)
    return [int(np.sum(graph[row] >= 0)) for row in range(ROWS[bg])]


def pack_params(cb):
    value = 1 if cb["bg"] == 2 else 0
    value |= cb["zc"] << 1
    value |= cb["ils"] << 10
    value |= cb["kp"] << 13
    value |= cb["filler"] << 27
    value |= cb["ncbc"] << 41
    value |= cb["lc"] << 56
    value |= cb["rows"] << 66
    value |= cb["max_iter"] << 72
    value |= cb["et"] << 78
    value |= cb["seq"] << 79
    return value


class Model:
    def __init__(self, path, row_order):
        self.process = subprocess.Popen([path, "--row-order", row_order, "--query"], stdin=subprocess.PIPE,
                                        stdout=subprocess.PIPE, text=True)

    def decode(self, cb, buffer):
        text = "".join("%02x" % (int(v) & 0xFF) for v in buffer)
        request = "decodecb %d %d %d %d %d %d %d %d %d %d %s\n" % (
            cb["bg"], cb["zc"], cb["ils"], cb["kp"], cb["filler"], cb["ncbc"], cb["lc"], cb["rows"],
            cb["max_iter"], cb["et"], text)
        self.process.stdin.write(request)
        self.process.stdin.flush()
        fields = self.process.stdout.readline().split()
        if len(fields) != 4 or fields[0] != "iters" or fields[2] != "bits":
            raise RuntimeError("model answers '%s' to a decodecb request" % " ".join(fields))
        bits = np.array([int(c) for c in fields[3]], dtype=int)
        if len(bits) != cb["kp"]:
            raise RuntimeError("model gives %d bits for K' = %d" % (len(bits), cb["kp"]))
        return int(fields[1]), bits

    def close(self):
        self.process.stdin.close()
        self.process.wait()


class Generator:
    def __init__(self, rng, model):
        self.rng = rng
        self.model = model
        self.degree_cache = {}

    # encoding
    def codeword(self, bg, zc, kp, info):
        k = SYSTEMATIC[bg] * zc
        block = np.concatenate([info, -np.ones(k - kp, dtype=int)]).reshape(-1, 1)
        params = {"bg": bg, "Zc": zc, "ils": lifting_index(zc), "K": k}
        word = encode_blocks(block, params)[:, 0].astype(int)
        assert len(word) == CODE_COLUMNS[bg] * zc
        assert np.all(word[kp - 2 * zc:k - 2 * zc] == -1) and np.sum(word == -1) == k - kp
        full = np.concatenate([info[:2 * zc], np.where(word < 0, 0, word)])
        assert _check_cw(_load_basegraph(lifting_index(zc), bg), zc, full), "codeword fails its parity check"
        return word

    # Bit selection walks the circular buffer from k0 and skips the filler, and each position p
    # is then mapped to its compressed index. The walk must agree with (k0' + j) mod Ncb'.
    def transmission(self, cb, word, rv, e, snr_db, scale):
        bg, zc, kp, filler = cb["bg"], cb["zc"], cb["kp"], cb["filler"]
        ncb, ncbc = cb["ncb"], cb["ncbc"]
        n = CODE_COLUMNS[bg] * zc
        k0 = (RV_STARTS[bg][rv] * ncb // n) * zc
        k0c = k0 - min(filler, max(0, k0 - (kp - 2 * zc)))
        buffer = word[:ncb]
        positions = np.nonzero(buffer != -1)[0]
        assert len(positions) == ncbc
        start = int(np.searchsorted(positions, k0))
        selected = positions[(start + np.arange(e)) % ncbc]
        compressed = np.where(selected < kp - 2 * zc, selected, selected - filler)
        assert np.array_equal(compressed, (k0c + np.arange(e)) % ncbc), "compressed order differs from k0'"
        bits = buffer[selected]

        signs = 1.0 - 2.0 * bits
        if snr_db is None:
            llrs = np.full(e, 24) * signs.astype(int)
        else:
            sigma = math.sqrt(1.0 / (2.0 * 10 ** (snr_db / 10.0)))
            received = signs + sigma * self.rng.standard_normal(e)
            llrs = np.clip(np.rint(scale * 2.0 * received / sigma ** 2), -LLR_MAX, LLR_MAX).astype(int)
        acc = np.zeros(ncbc, dtype=int)
        np.add.at(acc, compressed, llrs)
        return k0c, acc

    def snr_for(self, kp, e, offset):
        rate = min(kp / e, 0.95)
        return 10 * math.log10((2 ** (2 * rate) - 1) / 2) + offset

    def cb(self, group, bg, zc, kp=None, ncb=None, rv=0, e=None, max_iter=8, et=1, noise="awgn",
           offset=None, prior=None, rows=None, dead="zero", note=""):
        rng = self.rng
        k = SYSTEMATIC[bg] * zc
        n = CODE_COLUMNS[bg] * zc
        ils = lifting_index(zc)
        if kp is None:
            kb = 22 if bg == 1 else int(rng.choice([6, 8, 9, 10]))
            low = max(kb * previous_size(zc) + 1, 2 * zc + 1)
            kp = int(rng.integers(low, kb * zc + 1))
        assert 2 * zc < kp <= k
        filler = k - kp
        ncb = n if ncb is None else ncb
        assert k - 2 * zc <= ncb <= n
        ncbc = ncb - filler
        words = ceil_div(ncbc, WORD_LLRS)
        if e is None:
            e = int(rng.integers(min(kp + kp // 8, ncbc), ncbc + 1))
        assert 0 < e <= 16 * ncbc
        cb = {"group": group, "bg": bg, "zc": zc, "ils": ils, "kp": kp, "filler": filler, "ncb": ncb,
              "ncbc": ncbc, "words": words, "rv": rv, "e": e, "max_iter": max_iter, "et": et, "note": note}

        info = rng.integers(0, 2, kp)
        word = self.codeword(bg, zc, kp, info)
        if offset is None:
            offset = float(rng.uniform(1.2, 4.5))
        snr = None if noise == "clean" else self.snr_for(kp, e, offset)
        scale = float(rng.uniform(1.0, 4.0))
        k0c, acc = self.transmission(cb, word, rv, e, snr, scale)

        # an earlier transmission of the same CB, kept as 8-bit LLRs
        old = 0
        stored = np.zeros(ncbc, dtype=int)
        if prior is not None:
            prior_rv, prior_e = prior
            prior_k0c, prior_acc = self.transmission(cb, word, prior_rv, prior_e, snr, scale)
            old = min(words, ceil_div(prior_k0c + prior_e, WORD_LLRS))
            stored = np.clip(prior_acc, -LLR_MAX, LLR_MAX)
            stored[old * WORD_LLRS:] = 0
        lc = min(words, max(old, ceil_div(k0c + e, WORD_LLRS)))
        cb["old"] = old
        cb["lc"] = lc
        cb["rows"] = rows_for(bg, zc, kp, filler, ncbc, lc) if rows is None else rows

        image = np.zeros(words * WORD_LLRS, dtype=int)
        image[:ncbc] = np.clip(acc + stored, -LLR_MAX, LLR_MAX)
        image[lc * WORD_LLRS:] = 0
        cb["iters"], cb["bits"] = self.model.decode(cb, image[:lc * WORD_LLRS])
        cb["decoded"] = bool(np.array_equal(cb["bits"], info))

        # Words from Lc to W - 1 and the lanes past Ncb' read as zero in the CB buffer. With
        # dead="random" they hold garbage instead, which the loading rule must mask.
        if dead == "random":
            garbage = rng.integers(-128, 128, len(image))
            image[lc * WORD_LLRS:] = garbage[lc * WORD_LLRS:]
            image[ncbc:] = garbage[ncbc:]
        cb["image"] = image
        cb["circulants"] = sum(self.degrees(bg, ils)[:cb["rows"]])
        return cb

    def degrees(self, bg, ils):
        if (bg, ils) not in self.degree_cache:
            self.degree_cache[(bg, ils)] = degrees(bg, ils)
        return self.degree_cache[(bg, ils)]


# CB groups
def group_sizes(gen, bg, per_size, name):
    cbs = []
    for zc in SIZES:
        for _ in range(per_size):
            rv = int(gen.rng.integers(0, 4))
            et = int(gen.rng.random() < 0.75)
            cbs.append(gen.cb(name, bg, zc, rv=rv, et=et, max_iter=int(gen.rng.choice([6, 8, 10]))))
    return cbs


def group_filler_none(gen):
    cbs = []
    for bg, zc in [(1, 2), (1, 44), (1, 384), (2, 5), (2, 72), (2, 384)]:
        cbs.append(gen.cb("filler_none", bg, zc, kp=SYSTEMATIC[bg] * zc, rv=int(gen.rng.integers(0, 4))))
    return cbs


def group_filler_column(gen):
    cbs = []
    for bg, zc, kp in [(1, 384, 22 * 352 + 8), (1, 8, 7 * 22 + 3), (1, 208, 22 * 192 + 1),
                       (2, 384, 6 * 352 + 40), (2, 26, 6 * 24 + 1), (2, 12, 40), (2, 120, 8 * 112 + 5)]:
        assert SYSTEMATIC[bg] * zc - kp >= zc
        cbs.append(gen.cb("filler_column", bg, zc, kp=kp, rv=int(gen.rng.integers(0, 4))))
    return cbs


def group_k0_filler(gen):
    # k0 = 17Zc (BG1 rv 1) or 13Zc with a limited buffer (BG2 rv 1) falls inside the filler
    cbs = []
    for bg, zc, kp, ncb, rv in [(1, 4, 70, None, 1), (1, 6, 112, None, 1), (1, 2, 36, None, 1),
                                (1, 2, 20, 40, 2), (2, 64, 6 * 56 + 3, 25 * 64, 1),
                                (2, 384, 6 * 352 + 9, 25 * 384, 1), (2, 16, 6 * 15 + 1, 10 * 16, 2)]:
        cb = gen.cb("k0_filler", bg, zc, kp=kp, ncb=ncb, rv=rv)
        n = CODE_COLUMNS[bg] * zc
        k0 = (RV_STARTS[bg][rv] * cb["ncb"] // n) * zc
        assert kp - 2 * zc <= k0 < SYSTEMATIC[bg] * zc - 2 * zc, "k0 is not in the filler"
        cbs.append(cb)
    return cbs


def group_limited(gen):
    cbs = []
    for bg, zc in [(1, 384), (1, 52), (1, 7), (2, 384), (2, 30), (2, 3), (1, 176), (2, 144)]:
        kp = None
        for rv in range(4):
            k = SYSTEMATIC[bg] * zc
            n = CODE_COLUMNS[bg] * zc
            ncb = int(gen.rng.integers(k - 2 * zc, n))
            if rv == 0:
                ncb = k - 2 * zc
            cb = gen.cb("limited_buffer", bg, zc, kp=kp, ncb=ncb, rv=rv,
                        e=int(gen.rng.integers(k // 2, 2 * ncb)))
            kp = cb["kp"]
            cbs.append(cb)
    return cbs


def group_short(gen):
    # small E at rv 0 and 2 without a wrap, so Lc < W
    cbs = []
    for bg, zc in [(1, 384), (1, 96), (1, 11), (2, 384), (2, 52), (2, 9)]:
        for rv in (0, 2):
            k = SYSTEMATIC[bg] * zc
            cb = gen.cb("short_length", bg, zc, rv=rv, e=int(gen.rng.integers(k // 2, k)))
            assert cb["lc"] < cb["words"]
            cbs.append(cb)
    return cbs


def group_rows(gen):
    # E at rv 0 picks the last column, so R runs from 4 to every row
    cbs = []
    for bg, zc, targets in [(1, 64, [4, 5, 6, 9, 14, 20, 27, 35, 41, 45, 46]),
                            (2, 64, [4, 5, 7, 12, 18, 26, 33, 40, 41, 42]),
                            (1, 384, [4, 8, 16, 33, 46]), (2, 352, [4, 11, 29, 42])]:
        kp = SYSTEMATIC[bg] * zc - int(gen.rng.integers(0, zc // 2))
        filler = SYSTEMATIC[bg] * zc - kp
        ncbc = CODE_COLUMNS[bg] * zc - filler
        words = ceil_div(ncbc, WORD_LLRS)
        by_rows = {}
        for lc in range(1, words + 1):
            by_rows.setdefault(rows_for(bg, zc, kp, filler, ncbc, lc), []).append(lc)
        for rows in targets:
            lc = int(gen.rng.choice(by_rows[rows]))
            e = min(ncbc, lc * WORD_LLRS - int(gen.rng.integers(0, WORD_LLRS)))
            cb = gen.cb("rows", bg, zc, kp=kp, e=e, rv=0, offset=float(gen.rng.uniform(1.0, 3.0)))
            assert cb["rows"] == rows
            cbs.append(cb)
    return cbs


def group_iterations(gen):
    cbs = []
    for bg, zc, max_iter, et in [(1, 384, 1, 1), (1, 384, 1, 0), (2, 384, 1, 1), (2, 24, 1, 0),
                                 (1, 120, 3, 0), (1, 13, 5, 0), (2, 240, 4, 0), (2, 7, 10, 0),
                                 (1, 288, 12, 1), (2, 160, 20, 1), (1, 9, 2, 1), (2, 2, 63, 1)]:
        cbs.append(gen.cb("iterations", bg, zc, max_iter=max_iter, et=et, rv=int(gen.rng.integers(0, 4))))
    return cbs


def group_repetition(gen):
    cbs = []
    for bg, zc, factor in [(1, 16, 16), (1, 2, 9), (1, 60, 2.5), (2, 32, 16), (2, 4, 5), (2, 112, 1.7)]:
        k = SYSTEMATIC[bg] * zc
        kp = k - int(gen.rng.integers(0, zc))
        ncbc = CODE_COLUMNS[bg] * zc - (k - kp)
        e = int(factor * ncbc)
        cb = gen.cb("repetition", bg, zc, kp=kp, e=e, rv=int(gen.rng.integers(0, 4)),
                    offset=float(gen.rng.uniform(0.0, 4.0)))
        assert cb["e"] > cb["ncbc"]
        cbs.append(cb)
    return cbs


def group_combine(gen):
    # the buffer of an rv 2 or 3 retransmission combined with the stored rv 0 soft bits
    cbs = []
    for bg, zc in [(1, 384), (1, 36), (2, 384), (2, 15), (1, 256), (2, 80)]:
        k = SYSTEMATIC[bg] * zc
        rv = int(gen.rng.choice([2, 3]))
        cbs.append(gen.cb("combine", bg, zc, rv=rv, e=int(gen.rng.integers(k // 2, k)),
                          prior=(0, int(gen.rng.integers(k // 2, k))), offset=float(gen.rng.uniform(-1.0, 1.0))))
    return cbs


def group_clean(gen):
    cbs = []
    for bg, zc in [(1, 384), (1, 2), (2, 384), (2, 2), (1, 104), (2, 56)]:
        n = CODE_COLUMNS[bg] * zc
        cbs.append(gen.cb("clean", bg, zc, noise="clean", et=1, rv=0, e=n // 2))
    return cbs


def group_dead(gen):
    cbs = []
    for bg, zc, e_factor, rv in [(1, 384, 0.6, 0), (1, 20, 0.7, 0), (2, 384, 0.5, 0), (2, 10, 0.8, 0),
                                 (1, 144, 1.0, 1), (2, 44, 1.0, 3)]:
        k = SYSTEMATIC[bg] * zc
        cbs.append(gen.cb("dead_region", bg, zc, rv=rv, e=int(e_factor * CODE_COLUMNS[bg] * zc) if rv else
                          int(e_factor * k), dead="random"))
    return cbs


def group_budget(gen):
    # the decoder budget's CB: BG1, Zc 384, K' 8448, E 16896, 8 iterations, ET off
    cb = gen.cb("budget", 1, 384, kp=8448, e=16896, rv=0, max_iter=8, et=0)
    assert cb["rows"] == 24
    return [cb]


def ci_groups(gen):
    return [group_clean(gen), group_budget(gen), group_sizes(gen, 1, 1, "bg1_sizes"),
            group_sizes(gen, 2, 1, "bg2_sizes"), group_filler_none(gen), group_filler_column(gen),
            group_k0_filler(gen), group_limited(gen), group_short(gen), group_rows(gen),
            group_iterations(gen), group_repetition(gen), group_combine(gen), group_dead(gen)]


def long_groups(gen):
    return [group_sizes(gen, 1, 4, "bg1_sizes_long"), group_sizes(gen, 2, 4, "bg2_sizes_long"),
            group_limited(gen), group_short(gen), group_rows(gen), group_iterations(gen),
            group_repetition(gen), group_combine(gen), group_dead(gen)]


# hand-over gaps and hold modes: 0 releases at once, 1 holds until the next CB has
# been loaded and had time to decode, 2 reads slowly and releases late
def schedule(gen, cbs):
    for index, cb in enumerate(cbs):
        cb["seq"] = index % 16
        cb["gap"] = int(gen.rng.choice([0, 0, 0, 1, 2, 5, 17, 60]))
        cb["hold"] = int(gen.rng.choice([0, 0, 1, 1, 2]))
        cb["hold_cycles"] = 0
    for index, cb in enumerate(cbs):
        if index + 1 == len(cbs):
            cb["hold"] = 0
        elif cb["hold"] == 1:
            following = cbs[index + 1]
            cb["hold_cycles"] = HOLD_PER_CIRCULANT * following["max_iter"] * following["circulants"] + HOLD_MARGIN
        elif cb["hold"] == 2:
            cb["hold_cycles"] = int(gen.rng.integers(10, 300))


def word_text(values):
    return "".join("%02x" % (int(v) & 0xFF) for v in reversed(list(values)))


def write_vectors(path, groups):
    cbs = [cb for group in groups for cb in group]
    total_words = sum(cb["words"] for cb in cbs)
    total_hd = sum(ceil_div(cb["kp"], HD_BITS) for cb in cbs)
    with open(path, "w") as out:
        out.write("%d %d %d %d\n" % (len(groups), len(cbs), total_words, total_hd))
        for group in groups:
            out.write("group %s %d\n" % (group[0]["group"], len(group)))
            for cb in group:
                limit = (LIMIT_PER_CIRCULANT * cb["max_iter"] * cb["circulants"] +
                         LIMIT_PER_COLUMN * (SYSTEMATIC[cb["bg"]] + cb["rows"]) + LIMIT_MARGIN)
                out.write("cb %021x %d %d %d %d %d %d\n" % (pack_params(cb), cb["words"], cb["iters"], cb["gap"],
                                                            cb["hold"], cb["hold_cycles"], limit))
                image = cb["image"]
                for w in range(cb["words"]):
                    out.write(word_text(image[WORD_LLRS * w:WORD_LLRS * (w + 1)]) + "\n")
                bits = np.zeros(ceil_div(cb["kp"], HD_BITS) * HD_BITS, dtype=int)
                bits[:cb["kp"]] = cb["bits"]
                for a in range(len(bits) // HD_BITS):
                    value = 0
                    for b in range(HD_BITS):
                        value |= int(bits[HD_BITS * a + b]) << b
                    out.write("%032x\n" % value)


def write_listing(path, groups):
    with open(path, "w") as out:
        out.write("group index bg zc ils kp filler ncb ncbc W Lc old R rv E max_iter et iters decoded "
                  "seq gap hold hold_cycles note\n")
        for group in groups:
            for index, cb in enumerate(group):
                out.write("%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s\n" % (
                    cb["group"], index, cb["bg"], cb["zc"], cb["ils"], cb["kp"], cb["filler"], cb["ncb"],
                    cb["ncbc"], cb["words"], cb["lc"], cb["old"], cb["rows"], cb["rv"], cb["e"], cb["max_iter"],
                    cb["et"], cb["iters"], int(cb["decoded"]), cb["seq"], cb["gap"], cb["hold"],
                    cb["hold_cycles"], cb["note"] or "-"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--set", choices=["ci", "long"], default="ci")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model", default=os.path.join(ROOT, "build", "ldpc_model", "ldpc_model"))
    parser.add_argument("--row-order", default=os.path.join(ROOT, "rtl", "ldpc", "tables", "ldpc_row_order.txt"))
    parser.add_argument("--out", required=True, help="vector file")
    parser.add_argument("--listing", help="one line of parameters per CB")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    model = Model(args.model, args.row_order)
    gen = Generator(rng, model)
    groups = ci_groups(gen) if args.set == "ci" else long_groups(gen)
    model.close()
    schedule(gen, [cb for group in groups for cb in group])

    write_vectors(args.out, groups)
    if args.listing:
        write_listing(args.listing, groups)
    for group in groups:
        iters = [cb["iters"] for cb in group]
        failed = sum(1 for cb in group if not cb["decoded"])
        print("%-16s %3d CBs, %3d not decoded by the model, iterations %d to %d" % (
            group[0]["group"], len(group), failed, min(iters), max(iters)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
