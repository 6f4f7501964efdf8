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


def pick_code(rng, job):
    """A codable TB of modest size, so that a seed runs in seconds."""
    for _ in range(200):
        bg = rng.choice([1, 2, 2, 2])
        tbs = 8 * (rng.randint(3, 1200) if bg == 2 else rng.randint(500, 3000))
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

    jobs = []
    memory = []
    rderr = []
    wrerr = []
    count = rng.randint(1, 5)
    for k in range(count):
        job = {"id": "j%d" % k, "tag": TAG_BASE + k, "base": REGION * (k + 1),
               "et": rng.choice([0, 1]), "max_iter": rng.choice([0, 0, rng.randint(1, 12)]),
               "write_back": rng.choice([1, 1, 1, 0]), "llr": llr_mode(rng)}
        # The generator resolves "lc:" of a first transmission only, so retransmissions do not chain.
        earlier = [j for j in jobs if j["write_back"] and not j.get("combine")]
        if earlier and rng.random() < 0.3:
            # retransmission of an earlier TB, combined with what it wrote
            first = rng.choice(earlier)
            job.update({key: first[key] for key in ("bg", "tbs", "g", "qm", "nl", "tbs_lbrm", "base")})
            job.update(rv=rng.choice([2, 3, 1]), combine=1, stored_len="lc:" + first["id"],
                       data={"same_as": first["id"]})
        else:
            job["rv"] = rng.choice([0, 0, 0, 1, 2, 3])
            job, p = pick_code(rng, job)
            if rng.random() < 0.3:
                job["combine"] = 1
                job["stored_len"] = rng.randint(1, int(p["W"]))
                memory.append({"job": job["id"], "fill": "random"})
                if rng.random() < 0.3:
                    rderr.append({"job": job["id"], "cb": rng.randrange(int(p["C"])), "burst": 0})
            if job["write_back"] and rng.random() < 0.15:
                wrerr.append({"job": job["id"], "cb": rng.randrange(int(p["C"])), "burst": 0})
        jobs.append(job)

    # framing faults, each only where a later packet ends it
    for k, job in enumerate(jobs[:-1]):
        fault = rng.random()
        if fault < 0.06:
            job["packet"] = {"omit": True}
        elif fault < 0.12:
            job["packet"] = {"no_tlast": True}
        elif fault < 0.18:
            job["packet"] = {"extra_beats": rng.randint(1, 3)}
        elif fault < 0.24:
            job["packet"] = {"beats": rng.randint(1, 3)}
    for job in jobs:
        if rng.random() < 0.2:
            job.setdefault("packet", {})["gap"] = rng.randint(1, 8)

    # pushes and packets each keep job order, and interleave at random
    steps = [{"apb": "W", "addr": "0x01c", "data": hex(rng.randrange(128))}]
    if rng.random() < 0.5:
        steps.append({"apb": "W", "addr": "0x018", "data": rng.randint(1, 12)})
    pushes = [{"push": j["id"]} for j in jobs]
    packets = [{"packet": j["id"]} for j in jobs]
    while pushes or packets:
        source = pushes if pushes and (not packets or rng.random() < 0.6) else packets
        entry = source.pop(0)
        if rng.random() < 0.2:
            entry["gap"] = rng.randint(1, 300)
        steps.append(entry)
    steps.append({"waitsts": len(jobs)})

    return {"name": "random_%d" % seed, "seed": seed, "settings": settings, "jobs": jobs,
            "memory": memory, "rderr": rderr, "wrerr": wrerr, "steps": steps}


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
