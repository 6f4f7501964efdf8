#!/usr/bin/env python3
"""Write the kpd_ldpc random scenarios of a range of seeds and count how often each main setting was drawn."""

import argparse
import collections
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from gen_ldpc_case import derive  # noqa: E402
from gen_ldpc_random import scenario  # noqa: E402


def jobs_of(scenario):
    """Every job with its derived parameters, None for a descriptor in error. A stored
    length that names another job is resolved by the case generator, so it is left out
    of the derivation here."""
    for job in scenario["jobs"]:
        plain = dict(job)
        if isinstance(plain.get("stored_len"), str):
            plain["stored_len"] = 0
        yield job, derive(plain)


def seed_mode(scenario):
    steps = scenario["steps"]
    if scenario.get("enable") is False:
        return "FIFO full"
    if any("reset" in step for step in steps):
        return "reset"
    if any(step.get("apb") == "W" and step.get("addr") == "0x008" and step.get("data") == 0 for step in steps):
        return "ENABLE toggled"
    return "plain"


def error_kinds(scenario, job, params):
    kinds = [] if params is not None else ["descriptor error"]
    packet = job.get("packet", {})
    if packet.get("omit"):
        kinds.append("packet missing")
    if packet.get("no_tlast"):
        kinds.append("packet without tlast")
    if packet.get("extra_beats"):
        kinds.append("packet long")
    if packet.get("beats"):
        kinds.append("packet short")
    if any(entry["job"] == job["id"] for entry in scenario.get("rderr", [])):
        kinds.append("read error")
    if any(entry["job"] == job["id"] for entry in scenario.get("wrerr", [])):
        kinds.append("write error")
    return kinds


def count(scenarios):
    table = collections.defaultdict(collections.Counter)
    for scenario in scenarios:
        settings = scenario.get("settings", {})
        table["jobs per seed"][len(scenario["jobs"])] += 1
        table["seed mode"][seed_mode(scenario)] += 1
        for key in ("tb_ready_pct", "sts_ready_pct", "llr_valid_pct", "ar_ready_pct"):
            table[key][settings.get(key)] += 1
        for job, params in jobs_of(scenario):
            table["BG"][job["bg"]] += 1
            table["Qm"][job["qm"]] += 1
            table["NL"][job["nl"]] += 1
            table["rv"][job["rv"]] += 1
            table["combine"][job.get("combine", 0)] += 1
            table["write back"][job.get("write_back", 0)] += 1
            table["ET"][job.get("et", 0)] += 1
            table["MAX_ITER"]["register" if not job.get("max_iter") else "descriptor"] += 1
            table["limited buffer"][1 if job.get("tbs_lbrm") else 0] += 1
            table["LLRs"][job.get("llr", {}).get("mode", "clean")] += 1
            if params is not None:
                table["C"][params["C"]] += 1
                table["TB CRC"]["CRC24A" if params["L"] == 24 else "CRC16"] += 1
                table["E values"][len(set(params["E"]))] += 1
                table["E > Ncb'"][max(params["E"]) > params["Ncbc"]] += 1
            kinds = error_kinds(scenario, job, params)
            for kind in kinds or ["none"]:
                table["errors"][kind] += 1
    return table


def show(table, seeds):
    lines = [f"settings drawn over {seeds} seeds (per job unless named per seed)"]
    for name, counter in table.items():
        cells = ", ".join(f"{key} {value}" for key, value in
                          sorted(counter.items(), key=lambda item: (str(type(item[0])), item[0])))
        lines.append(f"{name:22s} {cells}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, required=True, help="seeds 1 to SEEDS")
    parser.add_argument("--out", required=True, help="folder of the scenarios")
    parser.add_argument("--settings", required=True, help="file of the counts")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    # one process for every seed, since starting the generator takes longer than drawing a seed
    drawn = []
    for seed in range(1, args.seeds + 1):
        drawn.append(scenario(seed))
        with open(os.path.join(args.out, "random_%d.json" % seed), "w") as handle:
            json.dump(drawn[-1], handle, indent=1)
            handle.write("\n")
    text = show(count(drawn), len(drawn))
    with open(args.settings, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
