#!/usr/bin/env python3
"""Descriptors, packet order and expected commands for the kpd_ldpc_job testbench.

Every parameter is derived here from the formulas of TS 38.212, sections
5.2.2, 5.3.2 and 5.4.2, as the LDPC specification states them, and the
segmentation values are checked against py3gpp's nrDLSCHInfo.
"""

import argparse
import math
import random
import re
import sys
from pathlib import Path

from py3gpp.nrDLSCHInfo import nrDLSCHInfo, getCBSInfo

TBS_MAX = 1277992
LIFT_SETS = [
    [2, 4, 8, 16, 32, 64, 128, 256],
    [3, 6, 12, 24, 48, 96, 192, 384],
    [5, 10, 20, 40, 80, 160, 320],
    [7, 14, 28, 56, 112, 224],
    [9, 18, 36, 72, 144, 288],
    [11, 22, 44, 88, 176, 352],
    [13, 26, 52, 104, 208],
    [15, 30, 60, 120, 240],
]
LIFT_INDEX = {z: i for i, zs in enumerate(LIFT_SETS) for z in zs}
LIFTS = sorted(LIFT_INDEX)
RV_FACTOR = {0: (0, 17, 33, 56), 1: (0, 13, 25, 43)}


def read_fields(defs_path):
    """Bit positions of the KPD_LDPC_* fields in the shared header."""
    fields = {}
    for line in Path(defs_path).read_text().splitlines():
        match = re.match(r"`define\s+KPD_LDPC_(\w+)\s+(\d+)(?::(\d+))?\s*$", line)
        if match:
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (high, low)
    return fields


class Packer:
    def __init__(self, fields):
        self.fields = fields

    def pack(self, prefix, values):
        word = 0
        for name, value in values.items():
            high, low = self.fields[prefix + name]
            width = high - low + 1
            assert 0 <= value < (1 << width), (prefix + name, value)
            word |= value << low
        return word


def ceil_div(a, b):
    return -(-a // b)


def segment(tbs, bg):
    """L, B, C, B', K', Kb, Zc, iLS, K, F, N, or None when B' is not a multiple of C."""
    crc = 24 if tbs > 3824 else 16
    b = tbs + crc
    kcb = 8448 if bg == 0 else 3840
    if b <= kcb:
        c, bprime = 1, b
    else:
        c = ceil_div(b, kcb - 24)
        bprime = b + 24 * c
    if bprime % c:
        return dict(L=crc, B=b, C=c, Bp=bprime, ok=False)
    kprime = bprime // c
    if bg == 0:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    zc = min(z for z in LIFTS if kb * z >= kprime)
    k = (22 if bg == 0 else 10) * zc
    n = (66 if bg == 0 else 50) * zc
    return dict(L=crc, B=b, C=c, Bp=bprime, Kp=kprime, Kb=kb, Zc=zc, iLS=LIFT_INDEX[zc],
                K=k, F=k - kprime, N=n, ok=True)


def check_py3gpp(tbs, bg, seg, stats):
    """Compare L, C, K', Zc, F and N with py3gpp where it applies."""
    if bg == 1:
        info = nrDLSCHInfo(tbs, 0.2)
    elif tbs > 292:
        info = nrDLSCHInfo(tbs, 0.9)
    else:
        cbs = getCBSInfo(seg["B"], 1)
        info = dict(L=seg["L"], BGN=1, C=cbs["C"], F=cbs["F"], Zc=cbs["Zc"], K=cbs["K"],
                    N=66 * cbs["Zc"])
    assert info["BGN"] == bg + 1
    got = dict(L=info["L"], C=int(info["C"]), Kp=int(info["K"] - info["F"]), Zc=int(info["Zc"]),
               F=int(info["F"]), N=int(info["N"]))
    for name, value in got.items():
        if seg[name] != value:
            raise SystemExit(f"py3gpp differs for TBS {tbs} BG{bg + 1}: {name} {seg[name]} != {value}")
    stats["py3gpp"] += 1


def derive(d, stats):
    """The job's parameters, or the name of the first failing check."""
    tbs, bg, qm, nl = d["TBS"], d["BG"], d["QM"], d["NL"]
    if tbs < 24 or tbs > TBS_MAX or tbs % 8:
        return "tbs", None
    if qm not in (2, 4, 6, 8):
        return "qm", None
    if nl not in (1, 2, 3, 4):
        return "nl", None
    seg = segment(tbs, bg)
    if not seg["ok"]:
        return "bprime", None
    check_py3gpp(tbs, bg, seg, stats)
    c, kprime, zc, k, f, n = seg["C"], seg["Kp"], seg["Zc"], seg["K"], seg["F"], seg["N"]
    lbrm = d["TBS_LBRM"]
    ncb = n if lbrm == 0 else min(n, (3 * lbrm) // (2 * c))
    if ncb < k - 2 * zc:
        return "ncb", None
    ncbc = ncb - f
    nlqm = nl * qm
    if d["G"] % nlqm:
        return "g", None
    q = d["G"] // nlqm
    if q < c:
        return "g", None
    e_lo = nlqm * (q // c)
    e_hi = nlqm * ceil_div(q, c)
    split = c - q % c
    if e_hi > 16 * ncbc:
        return "e", None
    if d["BASE"] % 512:
        return "base", None
    w = ceil_div(ncbc, 32)
    if d["COMBINE"] and d["STORED_LEN"] > w:
        return "stored", None
    k0 = (RV_FACTOR[bg][d["RV"]] * ncb // n) * zc
    k0p = k0 - min(f, max(0, k0 - (kprime - 2 * zc)))
    old = d["STORED_LEN"] if d["COMBINE"] else 0
    lc = min(w, max(old, ceil_div(k0p + e_hi, 32)))
    last = min(32 * lc, ncbc) - 1
    pos = last if last < kprime - 2 * zc else last + f
    column = pos // zc + 2
    rows = min(46, max(4, column - 21)) if bg == 0 else min(42, max(4, column - 9))
    starts = {}
    for e in (e_lo, e_hi):
        per = e // qm
        starts[e] = [(k0p + i * per) % ncbc if i < qm else 0 for i in range(8)]
    prm = dict(seg, Ncb=ncb, Ncbc=ncbc, Q=q, Elo=e_lo, Ehi=e_hi, split=split, k0=k0, k0p=k0p,
               W=w, old=old, Lc=lc, R=rows, starts=starts, stride=ceil_div(w, 16) * 512)
    return None, prm


def commands(packer, d, prm, mode, seq):
    """Expected rx, harq and out commands of one job, and the next sequence number."""
    rx, hq, out = [], [], []
    tag = d["TAG"]
    if mode == "missing":
        out.append(packer.pack("OUTC_", dict(KIND=2, TAG=tag, FIRST=1, LAST=1,
                                             STORED_LEN=d["STORED_LEN"])))
        return rx, hq, out, seq
    if mode == "drop":
        rx.append(packer.pack("RXC_", dict(KIND=1, TAG=tag, FIRST=1, LAST=1)))
        out.append(packer.pack("OUTC_", dict(KIND=1, TAG=tag, FIRST=1, LAST=1,
                                             STORED_LEN=d["STORED_LEN"])))
        return rx, hq, out, seq
    c = prm["C"]
    wr_len = prm["Lc"] if d["WRITE_BACK"] else 0
    stored = prm["Lc"] if d["WRITE_BACK"] else d["STORED_LEN"]
    for r in range(c):
        e = prm["Elo"] if r < prm["split"] else prm["Ehi"]
        cb_seq = (seq + r) % 16
        starts = sum(s << (15 * i) for i, s in enumerate(prm["starts"][e]))
        cbp = packer.pack("P_", dict(BG=d["BG"], ZC=prm["Zc"], ILS=prm["iLS"], KPRIME=prm["Kp"],
                                     FILLER=prm["F"], NCBC=prm["Ncbc"], COMB_LEN=prm["Lc"],
                                     ROWS=prm["R"], MAX_ITER=d["MAX_ITER"], ET=d["ET"],
                                     SEQ=cb_seq))
        first, last = int(r == 0), int(r == c - 1)
        rx.append(packer.pack("RXC_", dict(KIND=0, TAG=tag, FIRST=first, LAST=last, E=e,
                                           QM=d["QM"], E_STREAM=e // d["QM"], STARTS=starts,
                                           OLD_LEN=prm["old"], WRITE_BACK=d["WRITE_BACK"],
                                           CBP=cbp)))
        hq.append(packer.pack("HQC_", dict(ADDR=d["BASE"] + r * prm["stride"], RD_LEN=prm["old"],
                                           WR_LEN=wr_len, FIRST=first, LAST=last,
                                           JOB_WORDS=c * wr_len, CACHE=d["CACHE"],
                                           PROT=d["PROT"])))
        out.append(packer.pack("OUTC_", dict(KIND=0, TAG=tag, FIRST=first, LAST=last, SEQ=cb_seq,
                                             KPRIME=prm["Kp"], CBS=c, TBS=d["TBS"],
                                             CRC24A=int(d["TBS"] > 3824), STORED_LEN=stored)))
    return rx, hq, out, (seq + c) % 16


def base_desc(rng):
    return dict(TAG=0, BG=rng.randrange(2), RV=rng.randrange(4), QM=rng.choice((2, 4, 6, 8)),
                NL=rng.randint(1, 4), MAX_ITER=rng.randint(1, 63), ET=rng.randrange(2),
                COMBINE=rng.randrange(2), WRITE_BACK=rng.randrange(2), TBS=0, G=0, TBS_LBRM=0,
                BASE=rng.randrange(1 << 31) * 512, STORED_LEN=0, CACHE=rng.randrange(16),
                PROT=rng.randrange(8))


def random_tbs(rng, bg, valid=True):
    while True:
        tbs = 8 * int(math.exp(rng.uniform(math.log(3), math.log(TBS_MAX // 8))))
        if tbs < 24:
            continue
        if not valid or segment(tbs, bg)["ok"]:
            return tbs


def fill_rate(rng, d, e_scale=None):
    """Choose G for a valid E and STORED_LEN below W; returns the segmentation."""
    seg = segment(d["TBS"], d["BG"])
    c, f, n = seg["C"], seg["F"], seg["N"]
    if d["TBS_LBRM"]:
        ncb = min(n, (3 * d["TBS_LBRM"]) // (2 * c))
    else:
        ncb = n
    ncbc = ncb - f
    nlqm = d["NL"] * d["QM"]
    scale = e_scale if e_scale is not None else rng.choice((0.2, 0.5, 1.0, 1.5, 3.0, 8.0))
    per = max(1, int(scale * ncbc / nlqm))
    per = min(per, 16 * ncbc // nlqm)
    per = min(per, ((1 << 24) - 1) // (c * nlqm) - 1)
    if per < 1:
        return None
    rem = rng.randrange(c) if per * c * nlqm + c * nlqm < (1 << 24) and rng.random() < 0.7 else 0
    if (per + 1) * nlqm > 16 * ncbc:
        rem = 0
    d["G"] = nlqm * (per * c + rem)
    w = ceil_div(ncbc, 32)
    d["STORED_LEN"] = rng.randint(0, w) if rng.random() < 0.9 else rng.randrange(1024)
    if d["STORED_LEN"] > w:
        d["COMBINE"] = 0
    return dict(seg, Ncbc=ncbc, Ncb=ncb, W=w)


def valid_desc(rng, bg=None, tbs=None, lbrm=None):
    for _ in range(1000):
        d = base_desc(rng)
        if bg is not None:
            d["BG"] = bg
        d["TBS"] = tbs if tbs is not None else random_tbs(rng, d["BG"])
        if lbrm is not None:
            d["TBS_LBRM"] = lbrm
        elif rng.random() < 0.3:
            d["TBS_LBRM"] = min((1 << 21) - 1, int(d["TBS"] * rng.uniform(0.9, 3.0)))
        seg = segment(d["TBS"], d["BG"])
        if d["TBS_LBRM"] and seg["ok"]:
            if min(seg["N"], 3 * d["TBS_LBRM"] // (2 * seg["C"])) < seg["K"] - 2 * seg["Zc"]:
                d["TBS_LBRM"] = 0
        if fill_rate(rng, d) is not None:
            return d
    raise SystemExit("no valid descriptor found")


def build_jobs(rng, count, stats):
    jobs = []

    # every lifting size reachable in each base graph, from a full sweep of TBS
    for bg in (0, 1):
        found = {}
        for tbs in range(24, TBS_MAX + 1, 8):
            seg = segment(tbs, bg)
            if seg["ok"]:
                found.setdefault(seg["Zc"], []).append(tbs)
        stats[f"lifting sizes BG{bg + 1}"] = len(found)
        for zc in sorted(found):
            jobs.append(valid_desc(rng, bg=bg, tbs=rng.choice(found[zc]), lbrm=0))

    # largest TB, C at its maximum, and the smallest
    for bg in (0, 1):
        largest = TBS_MAX
        while not segment(largest, bg)["ok"]:
            largest -= 8
        stats[f"largest TBS BG{bg + 1}"] = largest
        jobs.append(valid_desc(rng, bg=bg, tbs=largest, lbrm=0))
        jobs.append(valid_desc(rng, bg=bg, tbs=24, lbrm=0))

    # B on and just above each Kb threshold of BG2
    thresholds = 0
    for b in (192, 200, 560, 568, 640, 648):
        d = valid_desc(rng, bg=1, tbs=b - 16, lbrm=0)
        if segment(d["TBS"], 1)["B"] == b:
            jobs.append(d)
            thresholds += 1
    stats["Kb thresholds BG2"] = thresholds

    # LBRM with Ncb below N and at N
    for _ in range(12):
        d = valid_desc(rng)
        seg = segment(d["TBS"], d["BG"])
        d["TBS_LBRM"] = max(1, (2 * seg["C"] * (seg["K"] - 2 * seg["Zc"]) + 2) // 3 + rng.randrange(200))
        if min(seg["N"], 3 * d["TBS_LBRM"] // (2 * seg["C"])) < seg["K"] - 2 * seg["Zc"]:
            d["TBS_LBRM"] += 2 * seg["C"]
        fill_rate(rng, d, 1.0)
        jobs.append(d)

    # k0 inside the filler bits
    found = 0
    for _ in range(20000):
        if found >= 10:
            break
        d = valid_desc(rng)
        d["RV"] = rng.randint(1, 3)
        err, prm = derive(d, stats)
        if err is None and prm["Kp"] - 2 * prm["Zc"] <= prm["k0"] < prm["K"] - 2 * prm["Zc"]:
            jobs.append(d)
            found += 1
    stats["k0 in filler"] = found

    # E an exact multiple of Ncb', E = 16·Ncb' and just above
    for kind in ("multiple", "limit", "above", "above_all"):
        made = 0
        for _ in range(2000):
            if made >= 4:
                break
            d = valid_desc(rng)
            d["NL"], d["QM"] = 1, 2
            d["TBS_LBRM"] = 0
            seg = segment(d["TBS"], d["BG"])
            c, ncbc = seg["C"], seg["N"] - seg["F"]
            unit = {"multiple": rng.randint(1, 4) * ncbc, "limit": 16 * ncbc,
                    "above": 16 * ncbc, "above_all": 16 * ncbc + 2}[kind]
            g = c * unit + (2 if kind == "above" else 0)
            if g >= (1 << 24) or unit % 2:
                continue
            d["G"] = g
            jobs.append(d)
            made += 1
        stats[f"E {kind}"] = made

    # one of each descriptor error
    def error_case(change):
        d = valid_desc(rng)
        change(d)
        jobs.append(d)

    for value in (0, 8, 16, 25, 1277993, 1278000, (1 << 21) - 8, 1001):
        error_case(lambda d, v=value: d.update(TBS=v))
    for value in (0, 1, 3, 5, 7, 9, 10, 12, 15):
        error_case(lambda d, v=value: d.update(QM=v))
    for value in (0, 5, 6, 7):
        error_case(lambda d, v=value: d.update(NL=v))
    made = 0
    while made < 8:
        d = valid_desc(rng)
        d["TBS"] = random_tbs(rng, d["BG"], valid=False)
        if not segment(d["TBS"], d["BG"])["ok"]:
            jobs.append(d)
            made += 1
    error_case(lambda d: d.update(G=d["G"] + 1))
    error_case(lambda d: d.update(G=d["NL"] * d["QM"] * (segment(d["TBS"], d["BG"])["C"] - 1)))
    error_case(lambda d: d.update(G=0))
    error_case(lambda d: d.update(TBS_LBRM=1))
    error_case(lambda d: d.update(TBS=TBS_MAX, BG=0, TBS_LBRM=24))
    error_case(lambda d: d.update(G=d["NL"] * d["QM"] * ((1 << 24) // (d["NL"] * d["QM"]) - 1)))
    for low in (1, 8, 256, 511):
        error_case(lambda d, v=low: d.update(BASE=d["BASE"] + v))
    for _ in range(3):
        d = valid_desc(rng)
        seg = segment(d["TBS"], d["BG"])
        prm = derive(d, stats)[1]
        w = prm["W"] if prm else 1
        d["COMBINE"] = 1
        d["STORED_LEN"] = min(1023, w + 1 + rng.randrange(4))
        jobs.append(d)
    d = valid_desc(rng)
    prm = derive(d, stats)[1]
    d["COMBINE"], d["WRITE_BACK"] = 0, 0
    d["STORED_LEN"] = min(1023, prm["W"] + 5)
    jobs.append(d)

    # random valid and invalid descriptors
    while len(jobs) < count:
        if rng.random() < 0.15:
            d = valid_desc(rng)
            field = rng.choice(("TBS", "QM", "NL", "G", "BASE", "TBS_LBRM", "STORED_LEN"))
            if field == "TBS":
                d["TBS"] = rng.randrange(1 << 21)
            elif field == "QM":
                d["QM"] = rng.randrange(16)
            elif field == "NL":
                d["NL"] = rng.randrange(8)
            elif field == "G":
                d["G"] = rng.randrange(1 << 24)
            elif field == "BASE":
                d["BASE"] = rng.randrange(1 << 40)
            elif field == "TBS_LBRM":
                d["TBS_LBRM"] = rng.randrange(1 << 21)
            else:
                d["COMBINE"] = 1
                d["STORED_LEN"] = rng.randrange(1024)
            jobs.append(d)
        else:
            jobs.append(valid_desc(rng))

    rng.shuffle(jobs)
    for index, d in enumerate(jobs):
        d["TAG"] = index % 256
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--defs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=600)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    packer = Packer(read_fields(args.defs))
    stats = {"py3gpp": 0}
    jobs = build_jobs(rng, args.jobs, stats)

    # Packets in job order, with some left out: each such job closes as
    # missing when the next packet, a later job's, reaches the front. Runs of
    # missing packets stay short, since a packet more than nine jobs ahead
    # is not yet visible to the job unit. The last job keeps its packet.
    present = []
    run = 0
    for index in range(len(jobs)):
        drop = index < len(jobs) - 1 and run < 3 and rng.random() < 0.08
        run = run + 1 if drop else 0
        present.append(not drop)

    errors = {}
    rx_all, hq_all, out_all = [], [], []
    stall = []
    seq = 0
    for index, d in enumerate(jobs):
        err, prm = derive(d, stats)
        if not present[index]:
            mode = "missing"
        elif err is not None:
            mode = "drop"
        else:
            mode = "decode"
        errors[err or "none"] = errors.get(err or "none", 0) + 1
        stats[mode] = stats.get(mode, 0) + 1
        rx, hq, out, seq = commands(packer, d, prm, mode, seq)
        rx_all += [(index, word) for word in rx]
        hq_all += [(index, word) for word in hq]
        out_all += [(index, word) for word in out]
        stall.append(int(mode == "decode" and prm["C"] >= 3 and rng.random() < 0.3))

    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    with open(out_dir / "jobs.txt", "w") as handle:
        handle.write(f"{len(jobs)}\n")
        for index, d in enumerate(jobs):
            fields = {name: d[name] for name in ("TAG", "BG", "RV", "QM", "NL", "MAX_ITER", "ET",
                                                 "COMBINE", "WRITE_BACK", "TBS", "G", "TBS_LBRM",
                                                 "BASE", "STORED_LEN", "CACHE", "PROT")}
            word = packer.pack("D_", fields)
            handle.write(f"{word:x} {int(present[index])} {stall[index]}\n")
    for name, rows in (("rx", rx_all), ("hq", hq_all), ("out", out_all)):
        with open(out_dir / f"{name}.txt", "w") as handle:
            handle.write(f"{len(rows)}\n")
            for index, word in rows:
                handle.write(f"{index} {word:x}\n")

    # every targeted case must be present, or the run fails here
    for name in ("tbs", "qm", "nl", "bprime", "g", "ncb", "e", "base", "stored", "none"):
        if errors.get(name, 0) == 0:
            raise SystemExit(f"no descriptor reaches check '{name}'")
    for name, value in stats.items():
        if value == 0:
            raise SystemExit(f"no case of '{name}'")
    print(f"{len(jobs)} jobs, checks {errors}, {stats}")
    print(f"{len(rx_all)} rx, {len(hq_all)} harq, {len(out_all)} out commands")


if __name__ == "__main__":
    sys.exit(main())
