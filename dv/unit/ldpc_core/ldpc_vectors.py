#!/usr/bin/env python3
"""Vectors for the kpd_ldpc_core smoke bench, independent of the design.

Info bits are encoded by py3gpp (nrLDPCEncode; the codeword is checked
against the base graph of the CB's iLS, and re-encoded with that graph when
py3gpp picks another iLS, which it does for BG2 with Zc <= 64). The bench
buffer is the compressed-order soft buffer of the spec (q = p below
K' - 2Zc, p - F from K - 2Zc), filled from k0' with E LLRs (noise-free or
AWGN), words past Lc and past W hold garbage that the core must ignore.
The expectation is the K' information bits.

Output format (hex and decimal tokens, one case after the other):
  ncases
  cbp(hex) kprime nwords maxiter et seq check_cycles
  nwords words of 256 bits (hex), LLR l of a word at bits 8l upwards
  ceil(K'/128) expected words of 128 bits (hex)
"""

import argparse
import math
import random

import numpy as np
from py3gpp.nrLDPCEncode import nrLDPCEncode, _load_basegraph, _gen_submat, _encode, _check_cw
from py3gpp.nrDLSCHInfo import getZarray

SETS_A = [2, 3, 5, 7, 9, 11, 13, 15]


def ils_of(zc):
    for i, s in enumerate(getZarray()):
        if zc in s:
            return i
    raise ValueError(zc)


def encode(bits, kprime, zc, bg):
    """Codeword after puncturing (N = 66Zc or 50Zc entries, filler -1)."""
    K = (22 if bg == 1 else 10) * zc
    cbs = np.concatenate([bits, -np.ones(K - kprime)]).reshape(-1, 1).astype(float)
    ils = ils_of(zc)
    bm = _load_basegraph(ils, bg)
    try:
        cw = nrLDPCEncode(cbs.copy(), bg)[:, 0].astype(int)
        full = np.concatenate([bits[:2 * zc], np.where(cw < 0, 0, cw)])
        ok = _check_cw(bm, zc, full)
    except ValueError:
        ok = False          # py3gpp cannot encode BG2 with K <= 640
    if not ok:
        # py3gpp chose another iLS (BG2, small Zc): encode with the CB's graph
        k_b = 22 if bg == 1 else 10
        a, binv, c1, c2 = _gen_submat(bm, k_b, zc, bg)
        s = np.concatenate([bits, np.zeros(K - kprime, int)]).astype(float)
        c = _encode(s, a, binv, c1, c2).astype(int)
        assert _check_cw(bm, zc, c)
        cw = c[2 * zc:].copy()
        cw[K - 2 * zc - (K - kprime):K - 2 * zc] = -1
        full = c
    return cw, full


def make_case(rng, bg, zc, kprime, e, rv, sigma, maxiter, et, seq, ncb=None, garbage=True):
    kg = 22 if bg == 1 else 10
    K = kg * zc
    N = (66 if bg == 1 else 50) * zc
    F = K - kprime
    bits = rng.integers(0, 2, kprime)
    cw, _full = encode(bits, kprime, zc, bg)
    Ncb = N if ncb is None else ncb
    ncbc = Ncb - F
    W = -(-ncbc // 32)
    m = ([0, 17, 33, 56] if bg == 1 else [0, 13, 25, 43])[rv]
    k0 = (m * Ncb // N) * zc
    k0p = k0 - min(F, max(0, k0 - (kprime - 2 * zc)))
    Lc = min(W, -(-(k0p + e) // 32))
    # compressed buffer: codeword position p -> compressed index q
    comp = np.zeros(ncbc, int)
    for p in range(Ncb):
        if p < kprime - 2 * zc:
            comp[p] = cw[p]
        elif p >= K - 2 * zc:
            comp[p - F] = cw[p]
    acc = np.zeros(ncbc, int)
    for t in range(e):
        q = (k0p + t) % ncbc
        y = (1 - 2 * comp[q]) + (sigma * rng.standard_normal() if sigma > 0 else 0.0)
        acc[q] += int(np.clip(np.round(y * 16), -127, 127))
    llr = np.clip(acc, -127, 127)
    nwords = 1024 if garbage else W
    words = []
    for w in range(nwords):
        val = 0
        for lane in range(32):
            q = 32 * w + lane
            if w < Lc and q < ncbc:
                x = int(llr[q])
            elif w < Lc:
                x = 0
            else:
                x = int(rng.integers(-128, 128)) if garbage else 0
            val |= (x & 255) << (8 * lane)
        words.append(val)
    # rows decoded
    qq = min(32 * Lc, ncbc) - 1
    p = qq if qq < kprime - 2 * zc else qq + F
    c = p // zc + 2
    R = max(4, c - (21 if bg == 1 else 9))
    R = min(R, 46 if bg == 1 else 42)
    cbp = ((0 if bg == 1 else 1) | (zc << 1) | (ils_of(zc) << 10) | (kprime << 13) | (F << 27)
           | (ncbc << 41) | (Lc << 56) | (R << 66) | (maxiter << 72) | (et << 78) | (seq << 79))
    nhd = -(-kprime // 128)
    exp = []
    for a in range(nhd):
        v = 0
        for b in range(128):
            n = 128 * a + b
            if n < kprime and bits[n]:
                v |= 1 << b
        exp.append(v)
    return dict(cbp=cbp, kprime=kprime, words=words, exp=exp, maxiter=maxiter, et=et, seq=seq,
                R=R, bg=bg, zc=zc, Lc=Lc, W=W)


def cases(kind, seed):
    rng = np.random.default_rng(seed)
    out = []
    if kind == "perf":
        out.append(make_case(rng, 1, 384, 8448, 16896, 0, 0.0, 8, 0, 0, garbage=False))
        return out
    spec = [
        # bg, zc, K', E, rv, sigma, maxiter, et
        (1, 384, 8448, 16896, 0, 0.0, 8, 0),     # budget case, noise-free
        (1, 384, 8448, 16896, 0, 0.45, 8, 0),    # budget case, AWGN
        (1, 2, 40, 120, 0, 0.0, 6, 0),           # smallest Zc, fillers
        (1, 13, 270, 600, 2, 0.0, 8, 1),         # k0 != 0, ET
        (1, 15, 320, 1200, 1, 0.3, 10, 1),     # rv 1, wraps
        (1, 56, 1200, 2400, 3, 0.0, 5, 0),
        (1, 144, 3100, 6500, 0, 0.4, 8, 1),
        (1, 320, 6900, 16000, 3, 0.3, 12, 1),    # rv 3, wraps
        (2, 52, 500, 2000, 2, 0.0, 8, 0),        # BG2 small Zc (py3gpp iLS case), wraps
        (2, 384, 3800, 9000, 0, 0.45, 8, 0),
        (2, 7, 60, 200, 0, 0.0, 6, 1),
        (2, 9, 88, 400, 3, 0.0, 8, 0),
        (2, 22, 200, 1100, 1, 0.35, 8, 1),
        (2, 104, 1000, 2000, 0, 0.0, 4, 0),
        (2, 240, 2300, 2600, 0, 0.0, 8, 1),      # high rate
        (1, 11, 230, 800, 0, 0.0, 3, 0),
    ]
    for i, (bg, zc, kp, e, rv, sg, mi, et) in enumerate(spec):
        out.append(make_case(rng, bg, zc, kp, e, rv, sg, mi, et, i % 16))
    return out


def write(path, cs):
    with open(path, "w") as f:
        f.write(f"{len(cs)}\n")
        for c in cs:
            f.write(f"{c['cbp']:x} {c['kprime']} {len(c['words'])} {c['maxiter']} {c['et']} {c['seq']}\n")
            for w in c["words"]:
                f.write(f"{w:064x}\n")
            for x in c["exp"]:
                f.write(f"{x:032x}\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--kind", default="test")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--meta")
    a = ap.parse_args()
    cs = cases(a.kind, a.seed)
    write(a.out, cs)
    if a.meta:
        with open(a.meta, "w") as f:
            for i, c in enumerate(cs):
                f.write(f"{i} bg={c['bg']} zc={c['zc']} R={c['R']} maxiter={c['maxiter']} et={c['et']} "
                        f"Lc={c['Lc']} W={c['W']}\n")


if __name__ == "__main__":
    main()
