"""Floating-point layered normalized min-sum decoder with the bit-true decoder's loading, row order,
factor and stopping rule, for accuracy runs."""

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph

FILLER = 1.0e6


def load(bg, zc, kp, F, ncbc, lc, rows, buffer):
    """APP values of columns 0 to Kg + R - 1 from a compressed soft buffer."""
    kg = 22 if bg == 1 else 10
    K = kg * zc
    n = np.arange((kg + rows) * zc)
    p = n - 2 * zc
    q = np.where(p < kp - 2 * zc, p, p - F)
    values = np.zeros(len(n))
    limit = min(ncbc, 32 * lc)
    take = (p >= 0) & ((p < kp - 2 * zc) | (p >= K - 2 * zc)) & (q < limit)
    values[take] = np.asarray(buffer, dtype=float)[q[take]]
    values[(p >= kp - 2 * zc) & (p < K - 2 * zc)] = FILLER
    return values.reshape(kg + rows, zc)


def decode(bg, zc, ils, kp, F, ncbc, lc, rows, buffer, order, max_iter, et, factor=0.75):
    """Returns (iterations, hard decisions of c_0 to c_{K'-1})."""
    graph = _load_basegraph(ils, bg)
    app = load(bg, zc, kp, F, ncbc, lc, rows, buffer)
    lanes = np.arange(zc)
    layers = []
    for row in [r for r in order if r < rows]:
        cols = np.where(graph[row] >= 0)[0]
        index = (lanes[None, :] + (graph[row, cols].astype(int) % zc)[:, None]) % zc
        layers.append((cols, index, np.zeros((len(cols), zc))))
    iterations = 0
    for iterations in range(1, max_iter + 1):
        changed = unsatisfied = False
        for cols, index, check in layers:
            a = app[cols[:, None], index]
            v = a - check
            mag = np.abs(v)
            first = np.argmin(mag, axis=0)
            min1 = mag[first, lanes]
            rest = mag.copy()
            rest[first, lanes] = np.inf
            min2 = rest.min(axis=0)
            negative = v < 0
            product = np.logical_xor.reduce(negative, axis=0)
            m = np.where(np.arange(len(cols))[:, None] == first[None, :], min2, min1) * factor
            check[:] = np.where(negative ^ product[None, :], -m, m)
            new = v + check
            app[cols[:, None], index] = new
            changed |= bool(np.any((new < 0) != (a < 0)))
            unsatisfied |= bool(np.any(np.logical_xor.reduce(a < 0, axis=0)))
        if et and not changed and not unsatisfied:
            break
    return iterations, (app.reshape(-1)[:kp] < 0).astype(int)
