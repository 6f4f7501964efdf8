"""Floating-point CRC-aided list-8 SC decoder for the BLER reference (TS 38.212 section 5.3.1)."""

import numpy as np


def f_exact(a, b):
    """LLR of the XOR of two bits, in the numerically safe form of 2 atanh(tanh(a/2) tanh(b/2))."""
    return (np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
            + np.log1p(np.exp(-np.abs(a + b))) - np.log1p(np.exp(-np.abs(a - b))))


def f_min_sum(a, b):
    return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))


def penalty(llr, bit):
    """ln(1 + exp(-(1 - 2 bit) llr)), the exact path-metric increment."""
    return np.logaddexp(0.0, -(1.0 - 2.0 * bit) * llr)


def list_decode(llrs, frozen, list_size=8, min_sum=False):
    """Paths as (metric, u) sorted best first, u holding all N decided bits."""
    f_node = f_min_sum if min_sum else f_exact
    code_length = len(llrs)
    n_log = code_length.bit_length() - 1
    alpha = [np.zeros((1, code_length >> d)) for d in range(n_log + 1)]
    left = [np.zeros((1, code_length >> d), np.int8) for d in range(n_log + 1)]
    alpha[0][0] = llrs
    u = np.zeros((1, code_length), np.int8)
    metric = np.zeros(1)

    for i in range(code_length):
        # LLR of leaf i on every path
        if i == 0:
            start = 0
        else:
            depth = n_log - 1 - ((i & -i).bit_length() - 1)
            half = code_length >> (depth + 1)
            a, b = alpha[depth][:, :half], alpha[depth][:, half:2 * half]
            alpha[depth + 1][:, :half] = b + (1 - 2 * left[depth + 1][:, :half]) * a
            start = depth + 1
        for depth in range(start, n_log):
            half = code_length >> (depth + 1)
            alpha[depth + 1][:, :half] = f_node(alpha[depth][:, :half], alpha[depth][:, half:2 * half])
        leaf = alpha[n_log][:, 0]

        if frozen[i]:
            metric = metric + penalty(leaf, 0)
            bits = np.zeros(len(metric), np.int8)
        else:
            candidates = np.concatenate([metric + penalty(leaf, 0), metric + penalty(leaf, 1)])
            keep = np.argsort(candidates, kind="stable")[:min(len(candidates), list_size)]
            parents = keep % len(metric)
            bits = (keep // len(metric)).astype(np.int8)
            metric = candidates[keep]
            alpha = [array[parents] for array in alpha]
            left = [array[parents] for array in left]
            u = u[parents]
        u[:, i] = bits

        # partial sums up the tree
        sums = bits[:, None]
        depth = n_log
        index = i
        while depth > 0 and index & 1:
            width = sums.shape[1]
            sums = np.concatenate([left[depth][:, :width] ^ sums, sums], axis=1)
            depth -= 1
            index >>= 1
        if depth > 0:
            left[depth][:, :sums.shape[1]] = sums

    order = np.argsort(metric, kind="stable")
    return [(metric[l], u[l]) for l in order]
