#!/usr/bin/env python3
"""kpd_ldpc_core smoke bench and budget run.

  run_ldpc_core.py --build DIR [--kind test|perf] [--seed N]

Builds the bench with Verilator (bound checker included), writes the
vectors (ldpc_vectors.py), runs, and checks: every CB decoded (bench PASS
lines), and for every CB with ET off whose hard-decision pass did not wait
for a release, the cycles and the per-iteration circulant and stall cycles
against the generator's cycle model. --kind perf runs the budget case
(BG1, Zc 384, K' 8448, E 16896, R 24, 8 iterations, ET off) and fails above
2,400 cycles.
"""

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "rtl", "ldpc", "tables"))
sys.path.insert(0, HERE)

import gen_ldpc_tables as G  # noqa: E402
import ldpc_vectors as V      # noqa: E402

BUDGET = 2400
RTL = ["kpd_ldpc_core.v", "kpd_ldpc_core_rom.v", "kpd_ldpc_core_shift.v", "kpd_ldpc_core_cnu.v",
       "kpd_ldpc_core_load.v", "kpd_ldpc_core_hd.v"]


def build(bdir):
    srcs = [os.path.join(ROOT, "rtl", "ldpc", f) for f in RTL]
    srcs += [os.path.join(ROOT, "rtl", "common", "kpd_ram_1r1w.v"),
             os.path.join(ROOT, "dv", "sva", "kpd_ldpc_core_checker.sv"),
             os.path.join(HERE, "tb_kpd_ldpc_core.sv")]
    deps = srcs + [os.path.join(ROOT, "rtl", "ldpc", "tables", "kpd_ldpc_core_tables.vh"),
                   os.path.join(ROOT, "rtl", "ldpc", "kpd_ldpc_defs.vh")]
    exe = os.path.join(bdir, "obj", "Vtb_kpd_ldpc_core")
    if os.path.exists(exe) and all(os.path.getmtime(d) < os.path.getmtime(exe) for d in deps):
        return exe
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", "8",
           "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
           "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "-I" + os.path.join(ROOT, "rtl", "ldpc"), "-I" + os.path.join(ROOT, "rtl", "common"),
           "--top-module", "tb_kpd_ldpc_core", "-Mdir", os.path.join(bdir, "obj")] + srcs
    with open(os.path.join(bdir, "build.log"), "w") as log:
        if subprocess.call(cmd, stdout=log, stderr=subprocess.STDOUT) != 0:
            print(open(os.path.join(bdir, "build.log")).read()[-4000:])
            print("FAIL ldpc_core: build")
            sys.exit(1)
    return exe


def run_once(a, exe, vec, cases, hold, scheds):
    out = subprocess.run([exe, "+vectors=" + vec, f"+hold={hold}"], capture_output=True, text=True,
                         cwd=a.build)
    text = out.stdout + out.stderr
    with open(os.path.join(a.build, f"sim_{a.kind}_hold{hold}.log"), "w") as f:
        f.write(text)
    fails = 0
    print(f"INFO ldpc_core: run with release hold {hold}")
    for line in text.splitlines():
        if line.startswith("PASS") or line.startswith("FAIL"):
            print(line)
        if line.startswith("FAIL") or "Assertion failed" in line or "%Error" in line:
            if not line.startswith("FAIL"):
                print("FAIL ldpc_core: " + line)
            fails += 1
    if "PASS ldpc_core all" not in text:
        fails += 1
    # cycle model comparison
    for line in text.splitlines():
        m = re.match(r"STAT case=(\d+) cycles=(\d+) hdwait=(\d+) iters=(\d+) (.*)", line)
        if not m:
            continue
        n, cyc, hw, its = (int(x) for x in m.groups()[:4])
        per = [tuple(int(y) for y in x.split("=")[1].split("/")) for x in m.group(5).split()]
        c = cases[n]
        tag = f"case {n} bg{c['bg']} zc {c['zc']} R {c['R']}"
        if hw:
            print(f"INFO ldpc_core {tag}: cycles {cyc}, per iteration {per} (no model comparison: "
                  f"hard-decision pass waited for the release)")
            continue
        res = G.simulate(c["bg"], scheds[c["bg"]], c["R"], c["maxiter"],
                         et_iters=its if c["et"] else None)
        ok = res["cycles"] == cyc and list(res["per_iter"]) == per
        print(f"{'PASS' if ok else 'FAIL'} ldpc_core_model {tag}: rtl {cyc} cycles {per}, "
              f"model {res['cycles']} cycles {res['per_iter']}")
        fails += 0 if ok else 1
        if a.kind == "perf":
            circ = [p[0] for p in per]
            st = [p[1] for p in per]
            print(f"PERF ldpc-decoder: {cyc} cycles from the first column load request to hd_valid "
                  f"(budget {BUDGET}); circulants/iteration {circ}; stalls/iteration {st} "
                  f"(total {sum(st)})")
            if cyc > BUDGET:
                print(f"FAIL perf-ldpc-decoder: {cyc} cycles > {BUDGET}")
                fails += 1
            else:
                print(f"PASS perf-ldpc-decoder: {cyc} cycles <= {BUDGET}")
    if out.returncode != 0:
        fails += 1
    return fails


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", required=True)
    ap.add_argument("--kind", default="test")
    ap.add_argument("--seed", type=int, default=1)
    a = ap.parse_args()
    os.makedirs(a.build, exist_ok=True)
    exe = build(a.build)
    cases = V.cases(a.kind, a.seed)
    vec = os.path.join(a.build, f"vectors_{a.kind}.txt")
    V.write(vec, cases)
    fails = 0
    holds = [0, 2500] if a.kind == "test" else [0]
    scheds = {bg: G.build(bg, G.basegraphs()) for bg in (1, 2)}
    for hold in holds:
        fails += run_once(a, exe, vec, cases, hold, scheds)
    print("PASS ldpc_core" if fails == 0 else f"FAIL ldpc_core ({fails} failures)")
    sys.exit(1 if fails else 0)


if __name__ == "__main__":
    main()
