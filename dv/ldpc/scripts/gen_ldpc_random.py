#!/usr/bin/env python3
"""Write one constrained-random kpd_ldpc scenario (JSON for gen_ldpc_case.py) from a seed."""

import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_ldpc_case import derive  # noqa: E402

REGION = 0x100000
TAG_BASE = 0x40
FIFO_DEPTH = 8


def pick_code(rng, job, small=False):
    """A codable TB of modest size, so that a seed runs in seconds."""
    for _ in range(200):
        bg = 2 if small else rng.choice([1, 2, 2, 2])
        tbs = 8 * (rng.randint(3, 120 if small else 1200) if bg == 2 else rng.randint(500, 3000))
        qm = rng.choice([2, 4, 6, 8])
        nl = rng.choice([1, 1, 2, 3, 4])
        rate = rng.uniform(0.25, 0.9)
        g = int((tbs + 24) / rate)
        g -= g % (nl * qm)
        lbrm = rng.choice([0, 0, 0, tbs * rng.randint(1, 3)])
        candidate = dict(job, bg=bg, tbs=tbs, qm=qm, nl=nl, g=max(g, nl * qm), tbs_lbrm=lbrm)
        p = derive(candidate)
        if p is not None:
            return candidate, p
    raise RuntimeError("no codable TB found")


def llr_mode(rng):
    kind = rng.random()
    if kind < 0.45:
        return {"mode": "clean", "amplitude": rng.randint(4, 60)}
    if kind < 0.9:
        return {"mode": "awgn", "snr_db": round(rng.uniform(-1.0, 6.0), 1),
                "scale": round(rng.uniform(1.0, 4.0), 1)}
    return {"mode": rng.choice(["random", "zero"])}


def break_descriptor(rng, job, p):
    """One of the descriptor errors, on an otherwise codable job."""
    kind = rng.choice(["base", "qm", "nl", "g", "stored"])
    if kind == "base":
        job.update(base=job["base"] + 0x100, write_back=1)
    elif kind == "qm":
        job["qm"] = rng.choice([0, 3, 5])
    elif kind == "nl":
        job["nl"] = rng.choice([0, 5, 7])
    elif kind == "g":
        job["g"] += 1
    else:
        job.update(combine=1, stored_len=rng.randint(int(p["W"]) + 1, 1023))
    job["broken"] = kind


def interleave(rng, jobs):
    """Pushes and packets each keep job order, and interleave at random."""
    steps = []
    pushes = [{"push": j["id"]} for j in jobs]
    packets = [{"packet": j["id"]} for j in jobs]
    while pushes or packets:
        source = pushes if pushes and (not packets or rng.random() < 0.6) else packets
        entry = source.pop(0)
        if rng.random() < 0.2:
            entry["gap"] = rng.randint(1, 300)
        steps.append(entry)
    return steps


def scenario(seed):
    rng = random.Random(seed)
    settings = {
        "rd_lat_min": rng.randint(1, 60),
        "wr_lat_min": rng.randint(1, 60),
        "ar_ready_pct": rng.choice([100, 100, 60, 25]),
        "aw_ready_pct": rng.choice([100, 100, 60, 25]),
        "w_ready_pct": rng.choice([100, 100, 70, 30]),
        "tb_ready_pct": rng.choice([100, 100, 50, 15]),
        "sts_ready_pct": rng.choice([100, 100, 50, 10]),
        "llr_valid_pct": rng.choice([100, 100, 80, 40]),
        "watchdog": 200000,
    }
    settings["rd_lat_max"] = settings["rd_lat_min"] + rng.randint(0, 150)
    settings["wr_lat_max"] = settings["wr_lat_min"] + rng.randint(0, 150)

    # At most one of these per seed, since each needs its own step order.
    draw = rng.random()
    mode = "fifo_full" if draw < 0.1 else "reset" if draw < 0.25 else "toggle" if draw < 0.4 else "plain"

    jobs = []
    memory = []
    rderr = []
    wrerr = []
    count = FIFO_DEPTH + 1 if mode == "fifo_full" else rng.randint(2 if mode != "plain" else 1, 5)
    for k in range(count):
        job = {"id": "j%d" % k, "tag": TAG_BASE + k, "base": REGION * (k + 1),
               "et": rng.choice([0, 1]), "max_iter": rng.choice([0, 0, rng.randint(1, 12)]),
               "write_back": rng.choice([1, 1, 1, 0]), "llr": llr_mode(rng)}

        # A retransmission combines what the last transmission of its TB left in memory,
        # which is the length that transmission's status returns.
        earlier = [j for j in jobs if "broken" not in j and (j["write_back"] or j.get("combine"))]
        if earlier and mode != "fifo_full" and rng.random() < 0.45:
            pick = rng.choice(earlier)
            root = pick.get("root") or pick["id"]
            last = [j for j in earlier if j["id"] == root or j.get("root") == root][-1]
            job.update({key: last[key] for key in ("bg", "tbs", "g", "qm", "nl", "tbs_lbrm", "base")})
            job.update(rv=rng.choice([2, 3, 1, 0]), combine=1, stored_len="sts:" + last["id"],
                       data={"same_as": root}, root=root)
            last["referenced"] = True
        else:
            job["rv"] = rng.choice([0, 0, 0, 1, 2, 3])
            job, p = pick_code(rng, job, small=mode == "fifo_full")
            if rng.random() < 0.3:
                job["combine"] = 1
                job["stored_len"] = rng.randint(1, int(p["W"]))
                memory.append({"job": job["id"], "fill": "random"})
                if rng.random() < 0.3:
                    rderr.append({"job": job["id"], "cb": rng.randrange(int(p["C"])), "burst": 0})
            if rng.random() < 0.08:
                break_descriptor(rng, job, p)
                memory = [e for e in memory if e["job"] != job["id"]]
                rderr = [e for e in rderr if e["job"] != job["id"]]
            elif job["write_back"] and rng.random() < 0.15:
                wrerr.append({"job": job["id"], "cb": rng.randrange(int(p["C"])), "burst": 0})
        jobs.append(job)

    # Jobs before a reset may be cut at any point, so they write nothing and nothing refers to them.
    split = rng.randint(1, count - 1) if mode in ("reset", "toggle") else count
    if mode == "reset":
        for job in jobs[split:]:
            if job.get("root") and int(job["root"][1:]) < split:
                job.update(rv=0, combine=0, stored_len=0, root=None, data="random")
        for job in jobs[:split]:
            job["write_back"] = 0
        wrerr = [e for e in wrerr if int(e["job"][1:]) >= split]

    # framing faults, each only where a later packet ends it
    for k, job in enumerate(jobs[:-1]):
        fault = rng.random()
        intact = job.get("referenced") or (mode == "toggle" and k == split - 1)
        if fault < 0.06 and not intact:
            job["packet"] = {"omit": True}
        elif fault < 0.12 and not intact:
            job["packet"] = {"no_tlast": True}
        elif fault < 0.18:
            job["packet"] = {"extra_beats": rng.randint(1, 3)}
        elif fault < 0.24:
            job["packet"] = {"beats": rng.randint(1, 3)}
    for job in jobs:
        if rng.random() < 0.2:
            job.setdefault("packet", {})["gap"] = rng.randint(1, 8)

    steps = [{"apb": "W", "addr": "0x01c", "data": hex(rng.randrange(128))}]
    if rng.random() < 0.5:
        steps.append({"apb": "W", "addr": "0x018", "data": rng.randint(1, 12)})
    enable = True
    if mode == "fifo_full":
        # ENABLE is clear while the FIFO fills, so the refused push is certain
        enable = False
        steps += [{"push": j["id"]} for j in jobs[:FIFO_DEPTH]]
        steps += [{"pushfull": jobs[FIFO_DEPTH]["id"]},
                  {"apb": "R", "addr": "0x00c", "expect": hex(0x001 | FIFO_DEPTH << 8)},
                  {"apb": "R", "addr": "0x098", "expect": 1},
                  {"apb": "W", "addr": "0x008", "data": 1, "gap": rng.randint(0, 200)}]
        steps += [{"packet": j["id"]} for j in jobs[:FIFO_DEPTH]]
        steps += [{"waitsts": 1}, {"push": jobs[FIFO_DEPTH]["id"]}, {"packet": jobs[FIFO_DEPTH]["id"]},
                  {"waitsts": count}]
    elif mode == "reset":
        # No waitsts after the reset: a cut job's status is counted by the model but never seen.
        steps += interleave(rng, jobs[:split])
        steps += [{"reset": rng.randint(1, 3000)}, {"apb": "R", "addr": "0x00c", "expect": 0},
                  {"apb": "R", "addr": "0x080", "expect": 0}, {"apb": "W", "addr": "0x01c", "data": hex(rng.randrange(128))}]
        steps += interleave(rng, jobs[split:])
    elif mode == "toggle":
        # Every earlier job has its status, so the jobs pushed now wait in the FIFO.
        later = jobs[split:]
        steps += interleave(rng, jobs[:split])
        steps += [{"waitsts": split}, {"apb": "W", "addr": "0x008", "data": 0}]
        steps += [{"push": j["id"]} for j in later]
        if rng.random() < 0.5:
            steps.append({"apb": "W", "addr": "0x018", "data": rng.randint(1, 12)})
        steps += [{"apb": "R", "addr": "0x00c", "expect": hex(0x001 | len(later) << 8)},
                  {"apb": "W", "addr": "0x008", "data": 1, "gap": rng.randint(0, 400)}]
        steps += [{"packet": j["id"]} for j in later]
        steps.append({"waitsts": count})
    else:
        steps += interleave(rng, jobs)
        steps.append({"waitsts": count})

    for job in jobs:
        for key in ("root", "referenced", "broken"):
            job.pop(key, None)
    result = {"name": "random_%d" % seed, "seed": seed, "settings": settings, "jobs": jobs,
              "memory": memory, "rderr": rderr, "wrerr": wrerr, "steps": steps}
    if not enable:
        result["enable"] = False
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
    with open(args.output, "w") as handle:
        json.dump(scenario(args.seed), handle, indent=1)
        handle.write("\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
