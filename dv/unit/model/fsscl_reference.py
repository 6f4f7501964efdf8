"""Fast-SSCL list-8 decoder written from the specification's "Decoder" section."""

import numpy as np

LIST = 8
METRIC_MAX = 4095
LARGEST_SPECIAL = 32

RATE0, RATE1, REPETITION, SPC, LEAF = 0, 1, 2, 3, 4


def node_kind(frozen, start, size):
    """First row of the node table that holds, or None to descend."""
    leaves = list(frozen[start:start + size])
    if all(leaves):
        return RATE0
    if size == 1:
        return LEAF
    if size > LARGEST_SPECIAL:
        return None
    if not any(leaves):
        return RATE1
    if all(leaves[:-1]) and not leaves[-1]:
        return REPETITION
    if size >= 4 and leaves[0] and not any(leaves[1:]):
        return SPC
    return None


def node_list(frozen):
    nodes = []
    pending = [(0, len(frozen))]
    while pending:
        start, size = pending.pop()
        kind = node_kind(frozen, start, size)
        if kind is None:
            pending.append((start + size // 2, size // 2))
            pending.append((start, size // 2))
        else:
            nodes.append((kind, start, size))
    return nodes


def polar_transform(bits):
    x = np.array(bits, dtype=np.int64)
    step = 1
    while step < len(x):
        view = x.reshape(-1, 2, step)
        view[:, 0, :] ^= view[:, 1, :]
        step *= 2
    return x


def node_llrs(channel, u, start, size):
    """LLRs of the node at leaves start..start+size-1, from the channel and the decided u."""
    alpha = channel
    low = 0
    width = len(channel)
    while width > size:
        half = width // 2
        left, right = alpha[:half], alpha[half:]
        if start < low + half:
            sign = np.where((left < 0) != (right < 0), -1, 1)
            alpha = sign * np.minimum(np.abs(left), np.abs(right))
        else:
            sums = polar_transform(u[low:low + half])
            alpha = np.clip(np.where(sums == 1, right - left, right + left), -127, 127)
            low += half
        width = half
    return alpha


def plus(metric, amount):
    return min(METRIC_MAX, metric + int(amount))


class Reference:
    def __init__(self):
        self.boundary_ties = 0   # equal metrics at ranks 7 and 8 of a full sort
        self.order_ties = 0      # equal magnitudes among the split positions
        self.kinds = [0] * 5

    def split(self, paths, changes):
        """changes[l] = (unflipped metric, flipped metric, change applied to a copy)."""
        candidates = []
        for index, (path, (keep, flipped, change)) in enumerate(zip(paths, changes)):
            candidates.append((keep, 2 * index, path, None))
            candidates.append((flipped, 2 * index + 1, path, change))
        candidates.sort(key=lambda c: (c[0], c[1]))
        if len(candidates) > LIST and candidates[LIST - 1][0] == candidates[LIST][0]:
            self.boundary_ties += 1
        survivors = []
        for metric, _, parent, change in candidates[:min(len(candidates), LIST)]:
            child = dict(parent, metric=metric, x=parent["x"].copy())
            if change is not None:
                change(child)
            survivors.append(child)
        return survivors

    def decode(self, llrs, frozen):
        channel = np.clip(np.array(llrs, dtype=np.int64), -127, 127)
        frozen = [int(b) for b in frozen]
        paths = [{"u": np.zeros(0, np.int64), "metric": 0, "bits": []}]
        for kind, start, size in node_list(frozen):
            self.kinds[kind] += 1
            for path in paths:
                a = node_llrs(channel, path["u"], start, size)
                path["a"] = a
                path["x"] = (a < 0).astype(np.int64)
                path["order"] = sorted(range(size), key=lambda i: (abs(int(a[i])), i))
                path["flag"] = 0

            if kind == RATE0:
                for path in paths:
                    path["metric"] = plus(path["metric"], -path["a"][path["a"] < 0].sum())
                    path["x"][:] = 0

            elif kind in (RATE1, LEAF):
                splits = min(LIST - 1, size)
                for t in range(splits):
                    changes = []
                    for path in paths:
                        weight = abs(int(path["a"][path["order"][t]]))

                        def change(p, t=t):
                            p["x"][p["order"][t]] ^= 1
                        changes.append((path["metric"], plus(path["metric"], weight), change))
                    paths = self.split(paths, changes)
                self.count_order_ties(paths, range(min(size, splits + 1)))

            elif kind == REPETITION:
                changes = []
                for path in paths:
                    a = path["a"]
                    cost = [int(-a[a < 0].sum()), int(a[a > 0].sum())]
                    preferred = 1 if cost[1] < cost[0] else 0
                    path["x"][:] = preferred
                    changes.append((plus(path["metric"], cost[preferred]),
                                    plus(path["metric"], cost[1 - preferred]),
                                    lambda p: p.__setitem__("x", 1 - p["x"])))
                paths = self.split(paths, changes)

            elif kind == SPC:
                for path in paths:
                    weakest = path["order"][0]
                    if path["x"].sum() % 2:
                        path["x"][weakest] ^= 1
                        path["metric"] = plus(path["metric"], abs(int(path["a"][weakest])))
                        path["flag"] = 1
                splits = min(LIST, size - 1)
                for t in range(1, splits + 1):
                    changes = []
                    for path in paths:
                        first = abs(int(path["a"][path["order"][0]]))
                        chosen = abs(int(path["a"][path["order"][t]]))
                        increment = chosen - first if path["flag"] else chosen + first

                        def change(p, t=t):
                            p["x"][p["order"][t]] ^= 1
                            p["x"][p["order"][0]] ^= 1
                            p["flag"] ^= 1
                        changes.append((path["metric"], plus(path["metric"], increment), change))
                    paths = self.split(paths, changes)
                self.count_order_ties(paths, range(min(size, splits + 2)))

            for path in paths:
                assert kind != SPC or path["x"].sum() % 2 == 0
                u = polar_transform(path["x"])
                path["u"] = np.concatenate([path["u"], u])
                path["bits"] = path["bits"] + [int(u[i]) for i in range(size) if not frozen[start + i]]

        ranked = sorted(range(len(paths)), key=lambda l: (paths[l]["metric"], l))
        return [(paths[l]["metric"], "".join(str(b) for b in paths[l]["bits"])) for l in ranked]

    def count_order_ties(self, paths, positions):
        """Ties in |a| among the positions the node splits on (and the next one)."""
        for path in paths:
            weights = [abs(int(path["a"][path["order"][i]])) for i in positions]
            if len(set(weights)) < len(weights):
                self.order_ties += 1
                return
