#!/usr/bin/env python3
"""Small numpy model of the spec's decoder, a debugging aid for the smoke
bench (not the project's bit-true reference model)."""

import os
import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))


def row_order(bg):
    for line in open(os.path.join(ROOT, "rtl/ldpc/tables/ldpc_row_order.txt")):
        if line.startswith(f"bg{bg}:"):
            return [int(x) for x in line.split(":")[1].split()]


DUMP = None


def sat(x, m=511):
    return np.clip(x, -m, m)


def decode(cbp, words):
    bg = 1 if (cbp & 1) == 0 else 2
    zc = (cbp >> 1) & 511
    ils = (cbp >> 10) & 7
    kp = (cbp >> 13) & 16383
    F = (cbp >> 27) & 16383
    ncbc = (cbp >> 41) & 32767
    Lc = (cbp >> 56) & 1023
    R = (cbp >> 66) & 63
    maxit = max(1, (cbp >> 72) & 63)
    et = (cbp >> 78) & 1
    kg = 22 if bg == 1 else 10
    bm = _load_basegraph(ils, bg).astype(int)
    lim = min(ncbc, 32 * Lc)
    ncols = kg + R
    app = np.zeros((ncols, zc), int)
    for c in range(2, ncols):
        for l in range(zc):
            p = (c - 2) * zc + l
            if c < kg and p >= kp - 2 * zc:
                app[c, l] = 511
                continue
            q = p if c < kg else p - F
            if q >= lim:
                continue
            x = (words[q // 32] >> (8 * (q % 32))) & 255
            app[c, l] = x - 256 if x >= 128 else x
    rows = [r for r in row_order(bg) if r < R]
    st = {r: None for r in rows}
    es = {}
    it = 0
    for it in range(1, maxit + 1):
        chg = False
        uns = False
        for r in rows:
            cols = [c for c in range(bm.shape[1]) if bm[r, c] >= 0]
            vs = []
            hds = []
            for k, c in enumerate(cols):
                s = bm[r, c] % zc
                a = np.roll(app[c], -s)
                if st[r] is None:
                    cold = 0
                else:
                    n1, n2, pos, sp = st[r]
                    m = np.where(pos == k, n2, n1)
                    cold = np.where(sp ^ es[(r, c)], -m, m)
                v = sat(a - cold)
                if DUMP is not None:
                    DUMP.append(("R", r, c, tuple(int(x) for x in a)))
                vs.append(v)
                hds.append(a < 0)
            mags = np.array([np.minimum(np.abs(v), 127) for v in vs])
            order = np.argsort(mags, axis=0, kind="stable")
            min1 = np.take_along_axis(mags, order[0:1], 0)[0]
            min2 = np.take_along_axis(mags, order[1:2], 0)[0]
            pos = order[0]
            signs = [v < 0 for v in vs]
            sp = np.bitwise_xor.reduce(np.array(signs), axis=0)
            n1 = (3 * min1) // 4
            n2 = (3 * min2) // 4
            if np.any(np.bitwise_xor.reduce(np.array(hds), axis=0)):
                uns = True
            for k, c in enumerate(cols):
                s = bm[r, c] % zc
                m = np.where(pos == k, n2, n1)
                cn = np.where(sp ^ signs[k], -m, m)
                na = sat(vs[k] + cn)
                if np.any((na < 0) != hds[k]):
                    chg = True
                app[c] = np.roll(na, s)
                if DUMP is not None:
                    DUMP.append((r, c, tuple(int(x) for x in na)))
                es[(r, c)] = signs[k]
            st[r] = (n1, n2, pos, sp)
        if et and not chg and not uns:
            break
    hd = (app[:kg] < 0).astype(int).reshape(-1)
    return hd[:kp], it


def read_vectors(path):
    toks = open(path).read().split()
    i = 0
    n = int(toks[i]); i += 1
    out = []
    for _ in range(n):
        cbp = int(toks[i], 16); kp = int(toks[i + 1]); nw = int(toks[i + 2]); i += 6
        words = [int(t, 16) for t in toks[i:i + nw]]; i += nw
        nh = -(-kp // 128)
        exp = [int(t, 16) for t in toks[i:i + nh]]; i += nh
        out.append((cbp, kp, words, exp))
    return out


if __name__ == "__main__":
    import sys
    for n, (cbp, kp, words, exp) in enumerate(read_vectors(sys.argv[1])):
        if len(sys.argv) > 2 and str(n) not in sys.argv[2].split(","):
            continue
        hd, it = decode(cbp, words)
        bits = np.array([(exp[b // 128] >> (b % 128)) & 1 for b in range(kp)])
        print(n, "errors", int(np.sum(hd != bits)), "iters", it)
