#!/usr/bin/env python3
"""Stimulus and expected values for the kpd_ldpc_rx unit testbench.

The expected combined words come from the rate-recovery and combining rules
of the specification, computed here on whole soft buffers, and never from
the RTL.
"""

import argparse
import os
import random

LANES = 32
WORDS_MAX = 792
NCB_MAX = WORDS_MAX * LANES

# command fields, as in kpd_ldpc_defs.vh
RXC_KIND = 0
RXC_TAG = 1
RXC_FIRST = 9
RXC_LAST = 10
RXC_E = 11
RXC_QM = 30
RXC_E_STREAM = 34
RXC_STARTS = 52
RXC_OLD_LEN = 172
RXC_WRITE_BACK = 182
RXC_CBP = 183
RXC_W = 266

P_BG = 0
P_ZC = 1
P_ILS = 10
P_KPRIME = 13
P_FILLER = 27
P_NCBC = 41
P_COMB_LEN = 56
P_ROWS = 66
P_MAX_ITER = 72
P_ET = 78
P_SEQ = 79


def ceil_div(a, b):
    return -(-a // b)


def clamp(value, low, high):
    return max(low, min(high, value))


class Job:
    def __init__(self, tag, drop=False):
        self.tag = tag
        self.drop = drop
        self.cbs = []
        self.beats = []
        self.short = 0
        self.long = 0


def cb_params(rng, ncb, comb_len, seq):
    word = 0
    word |= rng.randrange(2) << P_BG
    word |= rng.randrange(1, 385) << P_ZC
    word |= rng.randrange(8) << P_ILS
    word |= rng.randrange(1 << 14) << P_KPRIME
    word |= rng.randrange(1 << 14) << P_FILLER
    word |= ncb << P_NCBC
    word |= comb_len << P_COMB_LEN
    word |= rng.randrange(4, 47) << P_ROWS
    word |= rng.randrange(1, 64) << P_MAX_ITER
    word |= rng.randrange(2) << P_ET
    word |= (seq % 16) << P_SEQ
    return word


def make_cb_job(rng, tag, seq, ncb, qm, e_values, k0, old, write_back):
    """One decoded job: one command and one expected buffer per CB."""
    job = Job(tag)
    words = ceil_div(ncb, LANES)
    comb_len = min(words, max(old, ceil_div(k0 + max(e_values), LANES)))
    for index, e in enumerate(e_values):
        starts = [(k0 + i * (e // qm)) % ncb if i < qm else 0 for i in range(8)]
        cbp = cb_params(rng, ncb, comb_len, seq + index)
        cmd = RXC_KIND * 0
        cmd |= tag << RXC_TAG
        cmd |= (1 if index == 0 else 0) << RXC_FIRST
        cmd |= (1 if index == len(e_values) - 1 else 0) << RXC_LAST
        cmd |= e << RXC_E
        cmd |= qm << RXC_QM
        cmd |= (e // qm) << RXC_E_STREAM
        for i, start in enumerate(starts):
            cmd |= start << (RXC_STARTS + 15 * i)
        cmd |= old << RXC_OLD_LEN
        cmd |= write_back << RXC_WRITE_BACK
        cmd |= cbp << RXC_CBP
        stored = [[rng.randrange(-128, 128) for _ in range(LANES)] for _ in range(old)]
        job.cbs.append(dict(cmd=cmd, e=e, qm=qm, ncb=ncb, starts=starts, old=old,
                            write_back=write_back, comb_len=comb_len, cbp=cbp,
                            stored=stored))
    return job


def combine(cb, llrs):
    """Accumulate the CB's LLRs at their compressed indices and combine."""
    ncb = cb["ncb"]
    qm = cb["qm"]
    acc = [0] * ncb
    for t, llr in enumerate(llrs):
        acc[(cb["starts"][t % qm] + t // qm) % ncb] += llr
    for value in acc:
        assert -2048 <= value < 2048, "accumulator outside 12 bits"
    words = []
    for w in range(cb["comb_len"]):
        word = []
        for lane in range(LANES):
            q = LANES * w + lane
            if q >= ncb:
                word.append(0)
                continue
            stored = cb["stored"][w][lane] if w < cb["old"] else 0
            word.append(clamp(acc[q] + stored, -127, 127))
        words.append(word)
    return words


def pack_llrs(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & 0xFF) << (8 * lane)
    return word


def build_packet(rng, job, mode, next_tag):
    """Beats of the job's packet and the LLRs each CB receives.

    mode: normal, short_last, short_tag, long_last, long_tag, drop_last, drop_tag
    """
    total = sum(cb["e"] for cb in job.cbs)
    if job.drop:
        beats = rng.randrange(1, 6)
        llrs = [rng.randrange(-128, 128) for _ in range(beats * LANES)]
        received = 0
        with_tlast = mode == "drop_last"
    elif mode.startswith("short"):
        # whole beats, at least one so that the packet can be bound
        beats = rng.randrange(1, ceil_div(total, LANES))
        llrs = [rng.randrange(-128, 128) for _ in range(beats * LANES)]
        received = min(total, beats * LANES)
        with_tlast = mode == "short_last"
    else:
        beats = ceil_div(total, LANES)
        llrs = [rng.randrange(-128, 128) for _ in range(beats * LANES)]
        received = total
        with_tlast = True
    for index in range(beats):
        last = with_tlast and index == beats - 1
        if mode.startswith("long"):
            last = False
        job.beats.append((job.tag, 1 if last else 0, pack_llrs(llrs[index * LANES:(index + 1) * LANES])))
    if mode.startswith("long"):
        extra = rng.randrange(1, 4)
        for index in range(extra):
            last = mode == "long_last" and index == extra - 1
            job.beats.append((job.tag, 1 if last else 0,
                              pack_llrs([rng.randrange(-128, 128) for _ in range(LANES)])))
        job.long = 1
    if mode.startswith("short"):
        job.short = 1
    offset = 0
    for cb in job.cbs:
        take = max(0, min(cb["e"], received - offset))
        cb["llrs"] = llrs[offset:offset + take]
        cb["words"] = combine(cb, cb["llrs"])
        offset += cb["e"]
    # a packet ended by a tag change needs a next packet with another tag
    return mode.endswith("_tag")


def random_cb_job(rng, tag, seq, small=False):
    qm = rng.choice([2, 4, 6, 8])
    if small:
        ncb = rng.randrange(20, 300)
    else:
        ncb = rng.choice([rng.randrange(20, 2000), rng.randrange(2000, NCB_MAX + 1)])
    cbs = rng.randrange(1, 4)
    unit = qm * rng.choice([1, 2, 4])
    per_cb = rng.choice([rng.randrange(1, 40), rng.randrange(1, 400)])
    e_lo = unit * per_cb
    e_lo = min(e_lo, 16 * ncb - (16 * ncb) % unit)
    e_lo = max(e_lo, unit)
    e_hi = e_lo + (unit if rng.random() < 0.5 and e_lo + unit <= 16 * ncb else 0)
    split = rng.randrange(cbs + 1)
    e_values = [e_lo if r < split else e_hi for r in range(cbs)]
    k0 = rng.randrange(ncb)
    words = ceil_div(ncb, LANES)
    old = rng.choice([0, rng.randrange(words + 1)])
    write_back = rng.randrange(2)
    return make_cb_job(rng, tag, seq, ncb, qm, e_values, k0, old, write_back)


def write_case(path, jobs, perf=()):
    os.makedirs(path, exist_ok=True)
    beats = [beat for job in jobs for beat in job.beats]
    cbs = [cb for job in jobs if not job.drop for cb in job.cbs]
    stored = [word for cb in cbs for word in cb["stored"]]
    written = [word for cb in cbs if cb["write_back"] for word in cb["words"]]
    with open(os.path.join(path, "sizes.txt"), "w") as out:
        out.write("%d %d %d %d %d %d\n" % (len(jobs), len(beats), len(stored), len(written),
                                           len(cbs), len(perf)))
    with open(os.path.join(path, "jobs.txt"), "w") as out:
        for job in jobs:
            commands = [(1 | (job.tag << RXC_TAG))] if job.drop else [cb["cmd"] for cb in job.cbs]
            out.write("%x %x\n" % (job.tag, len(commands)))
            for command in commands:
                out.write("%067x\n" % command)
    with open(os.path.join(path, "beats.txt"), "w") as out:
        for tag, last, data in beats:
            out.write("%x %x %064x\n" % (tag, last, data))
    with open(os.path.join(path, "stored.txt"), "w") as out:
        for word in stored:
            out.write("%064x\n" % pack_llrs(word))
    with open(os.path.join(path, "written.txt"), "w") as out:
        for word in written:
            out.write("%064x\n" % pack_llrs(word))
    with open(os.path.join(path, "loads.txt"), "w") as out:
        for cb in cbs:
            out.write("%021x %x\n" % (cb["cbp"], cb["comb_len"]))
            for word in cb["words"]:
                out.write("%064x\n" % pack_llrs(word))
    with open(os.path.join(path, "reports.txt"), "w") as out:
        for job in jobs:
            out.write("%x %x\n" % (job.short, job.long))
    with open(os.path.join(path, "perf.txt"), "w") as out:
        for label, first, last, target in perf:
            out.write("%s %x %x %d\n" % (label, first, last, target))


def functional_case(seed, jobs_count, small):
    rng = random.Random(seed)
    jobs = []
    seq = 0
    tag = rng.randrange(256)
    force_tag_change = False
    modes = ["normal"] * 6 + ["short_last", "short_tag", "long_last", "long_tag"]
    for index in range(jobs_count):
        tag = (tag + 1) % 256
        if rng.random() < 0.12:
            job = Job(tag, drop=True)
            mode = rng.choice(["drop_last", "drop_tag"])
        else:
            job = random_cb_job(rng, tag, seq, small)
            seq += len(job.cbs)
            mode = rng.choice(modes)
            if mode.startswith("short") and sum(cb["e"] for cb in job.cbs) <= LANES:
                mode = "normal"
        if index == jobs_count - 1 and mode.endswith("_tag"):
            mode = mode.replace("_tag", "_last")
        build_packet(rng, job, mode, None)
        jobs.append(job)
    return jobs


def perf_case():
    """CBs of E <= Ncb' (E >= 8192) and with repetition, each Qm, one job each."""
    rng = random.Random(7)
    jobs = []
    perf = []
    beat_base = 0
    tag = 0x40
    seq = 0
    cases = []
    for qm in (2, 4, 6, 8):
        unit = 2 * qm
        cases.append(("qm%d_plain" % qm, qm, 25344, [unit * (8400 // unit), unit * (12000 // unit)], 3000, 95))
        cases.append(("qm%d_wrap" % qm, qm, 23128, [unit * (9000 // unit), unit * (9000 // unit)], 20000, 95))
        cases.append(("qm%d_repeat" % qm, qm, 2000, [unit * (9000 // unit), unit * (9000 // unit)], 1100, 50))
        cases.append(("qm%d_repeat_exact" % qm, qm, 1200, [qm * 1200, qm * 1200], 700, 50))
    # every stream in the same bank at the same time
    cases.append(("qm8_aligned", 8, 25344, [8192, 8192], 0, 95))
    cases.append(("qm4_aligned", 4, 25344, [8192, 8192], 64, 95))
    cases.append(("qm8_repeat_aligned", 8, 4096, [12288, 12288], 0, 50))
    for label, qm, ncb, e_values, k0, target in cases:
        tag = (tag + 1) % 256
        job = make_cb_job(rng, tag, seq, ncb, qm, e_values, k0, 0, 1)
        seq += len(e_values)
        build_packet(rng, job, "normal", None)
        offset = 0
        for index, cb in enumerate(job.cbs):
            first = beat_base + offset // LANES
            last = beat_base + (offset + cb["e"] - 1) // LANES
            # A beat shared with the next CB is taken only once that CB has
            # a buffer, which is not part of this CB's rate.
            if index + 1 < len(job.cbs) and (offset + cb["e"]) % LANES != 0:
                last -= 1
            perf.append(("%s_cb%d" % (label, index), first, last, target))
            offset += cb["e"]
        beat_base += len(job.beats)
        jobs.append(job)
    return jobs, perf


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="folder of the case files")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=24)
    parser.add_argument("--small", action="store_true", help="small Ncb', many wraps")
    parser.add_argument("--perf", action="store_true", help="input-rate case")
    args = parser.parse_args()
    if args.perf:
        jobs, perf = perf_case()
        write_case(args.out, jobs, perf)
    else:
        write_case(args.out, functional_case(args.seed, args.jobs, args.small))


if __name__ == "__main__":
    main()
