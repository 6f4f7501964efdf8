"""DCI chain model and test scenarios for the kpd_crc unit test."""

import os
import random

import numpy as np
import py3gpp
from py3gpp.helper import polar_precode_interleave

CRC_LEN = 24
NO_EVENTS = -1


def crc24c(bits):
    coded = py3gpp.nrCRCEncode(np.array(bits, dtype=int), "24C")
    return [int(b) for b in coded[-CRC_LEN:, 0]]


def k_of(size):
    return max(size, 12) + CRC_LEN


# transmitter side: TS 38.212 sections 7.3.2, 7.3.3 and 5.3.1.1
def encode_path(payload, k, rnti):
    info_len = k - CRC_LEN
    padded = list(payload) + [0] * (info_len - len(payload))
    parity = crc24c([1] * CRC_LEN + padded)
    for i in range(16):
        parity[8 + i] ^= (rnti >> (15 - i)) & 1
    block = padded + parity
    pattern = polar_precode_interleave(k)
    return sum(block[int(pattern[i])] << i for i in range(k))


# receiver side, written from the CRC check section of the specification
def check_decode(decode, snap):
    k = decode["k"]
    info_len = k - CRC_LEN
    pattern = polar_precode_interleave(k)
    winner = None
    for index, (bits, metric) in enumerate(decode["paths"]):
        received = [(bits >> i) & 1 for i in range(k)]
        block = [0] * k
        for i in range(k):
            block[int(pattern[i])] = received[i]
        info = block[:info_len]
        computed = crc24c([1] * CRC_LEN + info)
        diff = [block[info_len + i] ^ computed[i] for i in range(CRC_LEN)]
        if any(diff[:8]):
            continue
        value = int("".join(str(b) for b in diff[8:]), 2)
        match = None
        for value_r, type_r, valid_r in snap["rntis"]:
            if valid_r and value_r == value and (decode["rnti_mask"] >> type_r) & 1:
                match = type_r
                break
        if match is None:
            continue
        chosen = None
        for s, (size, _, types) in enumerate(snap["sizes"]):
            if not (decode["size_mask"] >> s) & 1 or size == 0 or size > info_len:
                continue
            if (types >> match) & 1 and not any(info[size:info_len]):
                chosen = size
                break
        if chosen is None:
            continue
        winner = (index, match, chosen, info[:chosen])
        break
    if winner is None:
        return None
    index, rnti_type, size, payload = winner
    metrics = [m for _, m in decode["paths"]]
    margin = min(m for i, m in enumerate(metrics) if i != index) - metrics[index]
    margin = max(-2048, min(2047, margin))
    picked = 0
    css = [n for n in range(10) if (decode["set_mask"] >> n) & 1 and snap["sets"][n][1]
           and (snap["sets"][n][0] >> rnti_type) & 1]
    uss = [n for n in range(10) if (decode["set_mask"] >> n) & 1 and not snap["sets"][n][1]
           and (snap["sets"][n][0] >> rnti_type) & 1]
    if css:
        picked = css[0]
    elif uss:
        picked = uss[0]
    header = (decode["cell"] | snap["frame"] << 2 | snap["slot"] << 12 | decode["first_sym"] << 19
              | (10 * snap["bwp"] + picked) << 23 | decode["al"] << 29 | decode["cce"] << 32
              | rnti_type << 40 | size << 43 | (margin & 0xFFF) << 51)
    word = sum(b << i for i, b in enumerate(payload))
    return [header] + [(word >> (64 * i)) & ((1 << 64) - 1) for i in range(3)]


class Test:
    def __init__(self, name, seed, ready=100, valid=100, noise=0, dp_reset=0, fill=0, budget=0):
        self.name = name
        self.rng = random.Random(seed)
        self.plusargs = {"READY": ready, "VALID": valid, "NOISE": noise, "DPRESET": dp_reset,
                         "FILL": fill, "BUDGET": budget}
        self.snaps = {}
        self.decodes = []
        self.seq = 0

    def snapshot(self, cell, ctx, sizes, sets, rntis, bwp=0):
        snap = {"frame": self.rng.randrange(1024), "slot": self.rng.randrange(80), "bwp": bwp,
                "mu": self.rng.randrange(4), "sizes": sizes, "sets": sets, "rntis": rntis}
        self.snaps[(cell, ctx)] = snap
        return snap

    def decode(self, cell, ctx, k, size_mask, rnti_mask, set_mask, paths, phase=0):
        metrics = sorted(self.rng.randrange(4096) for _ in range(8))
        full = []
        for index in range(8):
            bits = paths.get(index)
            if bits is None:
                bits = self.rng.getrandbits(k)
            full.append((bits, metrics[index]))
        self.decodes.append({
            "cell": cell, "ctx": ctx, "seq": self.seq, "k": k, "size_mask": size_mask,
            "rnti_mask": rnti_mask, "set_mask": set_mask, "paths": full, "phase": phase,
            "coreset": self.rng.randrange(3), "first_sym": self.rng.randrange(12),
            "cce": self.rng.randrange(256), "al": self.rng.randrange(5),
            "scrambled": self.rng.randrange(2), "class": self.rng.randrange(2)})
        self.seq = (self.seq + 1) & 0xFF
        return self.decodes[-1]

    def payload(self, size):
        return [self.rng.randrange(2) for _ in range(size)]

    def write(self, folder):
        os.makedirs(folder, exist_ok=True)
        snap_lines = []
        for (cell, ctx), snap in sorted(self.snaps.items()):
            words = [0] * 64
            words[0] = snap["frame"] | snap["slot"] << 10 | snap["bwp"] << 17 | snap["mu"] << 19
            for s, (size, klass, types) in enumerate(snap["sizes"]):
                words[4 + s] = size | klass << 8 | types << 16
            for n, (types, css) in enumerate(snap["sets"]):
                words[8 + n] = types | css << 8
            for r, (value, rtype, valid) in enumerate(snap["rntis"]):
                words[32 + r] = value | rtype << 16 | valid << 31
            for word in range(64):
                address = (cell * 8 + ctx) * 64 + word
                snap_lines.append(f"{address << 32 | words[word]:011x}")
        desc_lines, path_lines, beats, verdicts = [], [], [], []
        events = 0
        phase0_verdicts = 0
        phase0_first = None
        for d in self.decodes:
            desc = (d["coreset"] | d["first_sym"] << 2 | min(d["first_sym"] + 1, 13) << 6 | d["cce"] << 10
                    | d["al"] << 18 | d["k"] << 21 | d["size_mask"] << 29 | d["scrambled"] << 33
                    | d["class"] << 34 | d["rnti_mask"] << 35 | d["set_mask"] << 43)
            desc_lines.append(f"{d['phase'] << 77 | d['seq'] << 69 | d['ctx'] << 66 | d['cell'] << 64 | desc:020x}")
            for index, (bits, metric) in enumerate(d["paths"]):
                last = 1 if index == 7 else 0
                word = (d["phase"] << 193 | last << 192 | d["seq"] << 184 | d["k"] << 176
                        | metric << 164 | bits)
                path_lines.append(f"{word:049x}")
            result = check_decode(d, self.snaps[(d["cell"], d["ctx"])])
            verdicts.append(f"{d['cell'] << 3 | d['ctx']:02x}")
            if d["phase"] == 0:
                phase0_verdicts += 1
            if result is not None:
                events += 1
                if self.plusargs["DPRESET"] and d["phase"] == 0:
                    # only the result already on the port survives the reset
                    if phase0_first is None:
                        phase0_first = result
                        beats += [f"{b:016x}" for b in result]
                else:
                    beats += [f"{b:016x}" for b in result]
        counts = [len(snap_lines), len(desc_lines), len(path_lines), len(beats), len(verdicts), events,
                  phase0_verdicts, 0]
        for name, lines in (("snap", snap_lines), ("desc", desc_lines), ("path", path_lines),
                            ("beats", beats), ("verdict", verdicts),
                            ("counts", [f"{c & 0xFFFFFFFF:08x}" for c in counts])):
            with open(os.path.join(folder, name + ".hex"), "w") as handle:
                handle.write("\n".join(lines) + ("\n" if lines else ""))
        return {"hits": events, "decodes": len(self.decodes), "beats": len(beats)}


C_TYPE = 0
SI_TYPE = 4
P_TYPE = 5
RA_TYPE = 6
ALL_SETS_USS = [(0xFF, 0)] * 10


def basic_rntis(rng):
    return [(rng.randrange(1, 0xFFF0), C_TYPE, 1), (0xFFFF, SI_TYPE, 1), (0xFFFE, P_TYPE, 1)] + \
        [(rng.randrange(0x10000), rng.randrange(8), 0) for _ in range(13)]


def size_test(size, seed):
    t = Test(f"size_a{size}", seed)
    k = k_of(size)
    for n in range(4):
        cell, ctx = n % 4, (2 * n + 1) % 7
        rntis = basic_rntis(t.rng)
        sizes = [(size, 0, 0x01), (0, 0, 0), (0, 0, 0), (0, 0, 0)]
        t.snapshot(cell, ctx, sizes, ALL_SETS_USS, rntis)
        winner = [0, 3, 7, 1][n]
        bits = encode_path(t.payload(size), k, rntis[0][0])
        t.decode(cell, ctx, k, 0b0001, 0x01, 0b1, {winner: bits})
    return t


def type_miss_test(seed):
    t = Test("rnti_type_miss", seed)
    rntis = [(0x4601, RA_TYPE, 1), (0x1234, C_TYPE, 1)] + [(0, 0, 0)] * 14
    sizes = [(40, 1, 0xFF), (0, 0, 0), (0, 0, 0), (0, 0, 0)]
    t.snapshot(0, 0, sizes, ALL_SETS_USS, rntis)
    bits = encode_path(t.payload(40), 64, 0x4601)
    t.decode(0, 0, 64, 0b1, 0x01, 0b1, {2: bits})
    # control: the same path is taken when RA is in the mask
    t.decode(0, 0, 64, 0b1, 0x41, 0b1, {2: bits})
    # an invalid entry never matches
    rntis_off = [(0x4601, RA_TYPE, 0)] + [(0, 0, 0)] * 15
    t.snapshot(1, 2, sizes, ALL_SETS_USS, rntis_off)
    t.decode(1, 2, 64, 0b1, 0xFF, 0b1, {0: bits})
    return t


def crc_error_test(seed):
    t = Test("crc_error", seed)
    rntis = basic_rntis(t.rng)
    sizes = [(60, 0, 0x01), (0, 0, 0), (0, 0, 0), (0, 0, 0)]
    t.snapshot(2, 3, sizes, ALL_SETS_USS, rntis)
    k = k_of(60)
    for flip in (0, 30, 59, 60, 70, 83):
        bits = encode_path(t.payload(60), k, rntis[0][0]) ^ (1 << flip)
        t.decode(2, 3, k, 0b1, 0x01, 0b1, {0: bits})
    t.decode(2, 3, k, 0b1, 0x01, 0b1, {4: encode_path(t.payload(60), k, rntis[0][0])})
    return t


def padding_test(seed):
    t = Test("padding_nonzero", seed)
    rntis = basic_rntis(t.rng)
    c_rnti = rntis[0][0]
    sizes = [(11, 0, 0x01), (12, 0, 0x01), (0, 0, 0), (0, 0, 0)]
    t.snapshot(1, 1, sizes, ALL_SETS_USS, rntis)
    dirty = t.payload(11) + [1]
    clean = t.payload(11) + [0]
    t.decode(1, 1, 36, 0b01, 0x01, 0b1, {0: encode_path(dirty, 36, c_rnti)})
    t.decode(1, 1, 36, 0b11, 0x01, 0b1, {0: encode_path(dirty, 36, c_rnti)})
    t.decode(1, 1, 36, 0b11, 0x01, 0b1, {0: encode_path(clean, 36, c_rnti)})
    # size 0 does not take the C-RNTI type here
    sizes_si = [(11, 1, 0x10), (12, 0, 0x01), (0, 0, 0), (0, 0, 0)]
    t.snapshot(1, 4, sizes_si, ALL_SETS_USS, rntis)
    t.decode(1, 4, 36, 0b11, 0x11, 0b1, {0: encode_path(clean, 36, c_rnti)})
    # size 1 as the payload, with nonzero padding between 1 and 12
    tiny = [1] + [0] * 5 + [1] + [0] * 5
    sizes_one = [(1, 0, 0x01), (12, 0, 0x01), (0, 0, 0), (0, 0, 0)]
    t.snapshot(1, 5, sizes_one, ALL_SETS_USS, rntis)
    t.decode(1, 5, 36, 0b01, 0x01, 0b1, {0: encode_path(tiny, 36, c_rnti)})
    t.decode(1, 5, 36, 0b11, 0x01, 0b1, {0: encode_path(tiny, 36, c_rnti)})
    return t


def two_rnti_test(seed):
    t = Test("two_rntis", seed)
    rntis = [(0x1111, C_TYPE, 1), (0x2222, SI_TYPE, 1), (0x3333, P_TYPE, 1), (0x3333, C_TYPE, 1)] + \
        [(0, 0, 0)] * 12
    sizes = [(40, 0, 0x31), (0, 0, 0), (0, 0, 0), (0, 0, 0)]
    sets = [(0x01, 0), (0x30, 1), (0x01, 1)] + [(0, 0)] * 7
    t.snapshot(3, 2, sizes, sets, rntis, bwp=1)
    t.decode(3, 2, 64, 0b1, 0x11, 0b111, {1: encode_path(t.payload(40), 64, 0x2222)})
    t.decode(3, 2, 64, 0b1, 0x01, 0b111, {0: encode_path(t.payload(40), 64, 0x3333)})
    t.decode(3, 2, 64, 0b1, 0x21, 0b111, {0: encode_path(t.payload(40), 64, 0x3333)})
    t.decode(3, 2, 64, 0b1, 0x11, 0b001, {1: encode_path(t.payload(40), 64, 0x1111),
                                           2: encode_path(t.payload(40), 64, 0x2222)})
    t.decode(3, 2, 64, 0b1, 0x11, 0b110, {5: encode_path(t.payload(40), 64, 0x1111)})
    return t


def margin_test(seed):
    t = Test("margin_sign", seed)
    rntis = basic_rntis(t.rng)
    sizes = [(140, 0, 0x01), (0, 0, 0), (0, 0, 0), (0, 0, 0)]
    t.snapshot(0, 5, sizes, ALL_SETS_USS, rntis)
    plans = [(0, [10, 30, 40, 50, 60, 70, 80, 90]),
             (5, [10, 30, 40, 50, 60, 70, 80, 90]),
             (0, [0, 3000, 3001, 3002, 3003, 3004, 3005, 4095]),
             (7, [5, 100, 200, 300, 400, 500, 600, 4095]),
             (2, [4095] * 8)]
    for winner, metrics in plans:
        bits = encode_path(t.payload(140), 164, rntis[0][0])
        d = t.decode(0, 5, 164, 0b1, 0x01, 0b1, {winner: bits})
        d["paths"] = [(b, metrics[i]) for i, (b, _) in enumerate(d["paths"])]
    return t


def stream_test(name, seed, decodes, ready, valid, noise, dp_reset=0, phase_split=None, fill=0,
                modes=("hit", "hit", "hit", "miss", "flip")):
    t = Test(name, seed, ready=ready, valid=valid, noise=noise, dp_reset=dp_reset, fill=fill)
    contexts = [(c, x) for c in range(4) for x in range(8) if (c, x) != (3, 7)]
    for cell, ctx in contexts:
        size_list = [t.rng.choice([1, 11, 12, 13, 24, 40, 57, 99, 140]) for _ in range(3)]
        sizes = [(a, 0, t.rng.choice([0x01, 0x03, 0xFF])) for a in size_list] + [(0, 0, 0)]
        sets = [(t.rng.randrange(256), t.rng.randrange(2)) for _ in range(10)]
        t.snapshot(cell, ctx, sizes, sets, basic_rntis(t.rng), bwp=t.rng.randrange(4))
    for n in range(decodes):
        cell, ctx = t.rng.choice(contexts)
        snap = t.snaps[(cell, ctx)]
        s = t.rng.randrange(3)
        size = snap["sizes"][s][0]
        k = k_of(size)
        mode = t.rng.choice(modes)
        value = snap["rntis"][0][0] if mode != "miss" else t.rng.randrange(0x10000)
        bits = encode_path(t.payload(size), k, value)
        if mode == "flip":
            bits ^= 1 << t.rng.randrange(k)
        phase = 1 if phase_split is not None and n >= phase_split else 0
        t.decode(cell, ctx, k, 1 << s, 0x01, t.rng.randrange(1, 1024), {t.rng.randrange(8): bits}, phase)
    return t


def budget_test(seed):
    t = Test("decode_budget", seed, budget=200)
    rntis = basic_rntis(t.rng)
    sizes = [(140, 0, 0x01), (40, 0, 0x01), (0, 0, 0), (0, 0, 0)]
    t.snapshot(0, 0, sizes, ALL_SETS_USS, rntis)
    t.snapshot(2, 6, sizes, ALL_SETS_USS, rntis)
    for n in range(20):
        cell, ctx = ((0, 0), (2, 6))[n % 2]
        size = (140, 40)[(n // 2) % 2]
        paths = {7: encode_path(t.payload(size), k_of(size), rntis[0][0])} if n % 3 else {}
        t.decode(cell, ctx, k_of(size), 1 << ((n // 2) % 2), 0x01, 0b1, paths)
    return t


# Every K needs its own size, and a run has at most 32 contexts of four sizes each,
# so the sweep from A = 12 to 140 is split over two runs.
def k_sweep_test(name, seed, first, last):
    t = Test(name, seed)
    sizes = list(range(first, last + 1))
    contexts = [(c, x) for c in range(4) for x in range(8)]
    for n in range(0, len(sizes), 4):
        cell, ctx = contexts[n // 4]
        group = sizes[n:n + 4]
        rntis = basic_rntis(t.rng)
        slots = [(a, 0, 0x01) for a in group] + [(0, 0, 0)] * (4 - len(group))
        t.snapshot(cell, ctx, slots, ALL_SETS_USS, rntis, bwp=t.rng.randrange(4))
        for s, size in enumerate(group):
            bits = encode_path(t.payload(size), k_of(size), rntis[0][0])
            t.decode(cell, ctx, k_of(size), 1 << s, 0x01, 0b1, {size % 8: bits})
    return t


def all_tests(seed):
    tests = [size_test(a, seed + a) for a in (1, 11, 12, 40, 140)]
    tests += [k_sweep_test("k_sweep_low", seed + 5, 12, 75),
              k_sweep_test("k_sweep_high", seed + 6, 76, 140)]
    tests += [type_miss_test(seed), crc_error_test(seed), padding_test(seed), two_rnti_test(seed),
              margin_test(seed)]
    tests.append(stream_test("backpressure", seed + 1, 36, ready=1, valid=100, noise=0, fill=1,
                             modes=("hit",)))
    tests.append(budget_test(seed + 4))
    tests.append(stream_test("dp_reset", seed + 2, 0, ready=100, valid=100, noise=0, dp_reset=1))
    dp = tests[-1]
    contexts = sorted(dp.snaps)
    for n, (mode, phase) in enumerate([("hit", 0), ("hit", 0), ("hit", 0), ("hit", 0),
                                       ("hit", 1), ("miss", 1), ("hit", 1)]):
        cell, ctx = contexts[n]
        snap = dp.snaps[(cell, ctx)]
        size = snap["sizes"][0][0]
        value = snap["rntis"][0][0] if mode == "hit" else 0x0BAD
        snap["sizes"][0] = (size, 0, 0x01)
        dp.decode(cell, ctx, k_of(size), 0b1, 0x01, 0b1, {n % 8: encode_path(dp.payload(size), k_of(size), value)},
                  phase)
    tests.append(stream_test("random_mix", seed + 3, 60, ready=60, valid=50, noise=30))
    return tests
