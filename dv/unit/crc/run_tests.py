#!/usr/bin/env python3
"""Build the kpd_crc unit testbench, generate every scenario and run it."""

import argparse
import os
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import crc_vectors  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
SOURCES = [
    "rtl/common/kpd_fifo.v",
    "rtl/common/kpd_ram_sp.v",
    "rtl/crc/kpd_crc_path.v",
    "rtl/crc/kpd_crc_out.v",
    "rtl/crc/kpd_crc.v",
    "dv/sva/kpd_crc_checker.sv",
    "dv/unit/crc/tb_kpd_crc.sv",
]
INCLUDES = ["rtl/common", "rtl/tables"]


def build_verilator(build):
    obj = os.path.join(build, "obj")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "tb_kpd_crc", "-Mdir", obj, "-o", "tb_kpd_crc", "-j", "4"]
    command += [f"-I{os.path.join(ROOT, inc)}" for inc in INCLUDES]
    command += [os.path.join(ROOT, src) for src in SOURCES]
    run = subprocess.run(command, capture_output=True, text=True)
    if run.returncode != 0:
        print(run.stdout[-3000:] + run.stderr[-3000:])
        return None
    return [os.path.join(obj, "tb_kpd_crc")]


SEED_FIELD = "{seed}"


def build_second(build, command):
    listing = os.path.join(build, "files.f")
    with open(listing, "w") as handle:
        for inc in INCLUDES:
            handle.write(f"-I{os.path.join(ROOT, inc)}\n")
        for src in SOURCES[:-1]:
            handle.write(os.path.join(ROOT, src) + "\n")
    return command.format(files=listing, tb=os.path.join(ROOT, SOURCES[-1]), top="tb_kpd_crc",
                          seed=SEED_FIELD).split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "crc"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--simulator", choices=["verilator", "second"], default="verilator")
    parser.add_argument("--sim-command", default="", help="command template of the second simulator")
    parser.add_argument("--only", help="run just this test")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    tests = crc_vectors.all_tests(args.seed)
    if args.only:
        tests = [t for t in tests if t.name == args.only]
    if args.simulator == "verilator":
        base = build_verilator(args.build)
    else:
        base = build_second(args.build, args.sim_command)
    passed = failed = 0
    if base is None:
        print("FAIL build: testbench did not compile")
        failed = 1
        tests = []
    for test in tests:
        folder = os.path.join(args.build, test.name)
        info = test.write(folder)
        plusargs = [f"+DIR={folder}", f"+TEST={test.name}", f"+SEED={args.seed}"]
        plusargs += [f"+{key}={value}" for key, value in test.plusargs.items()]
        if args.simulator == "second":
            command = [part.replace(SEED_FIELD, str(args.seed)) for part in base] + plusargs
        else:
            command = base + plusargs + [f"+verilator+seed+{args.seed}"]
        try:
            run = subprocess.run(command, capture_output=True, text=True, timeout=900)
            output = run.stdout + run.stderr
            verdicts = [line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))]
            if run.returncode == 0 and verdicts == [f"PASS {test.name}"]:
                print(f"PASS {test.name} ({info['decodes']} decodes, {info['hits']} hits)")
                passed += 1
            else:
                reason = verdicts[0].split(": ", 1)[-1] if verdicts else "no verdict line"
                errors = [line for line in output.splitlines() if "Assertion" in line]
                print(f"FAIL {test.name}: {reason}; exit {run.returncode}; {' | '.join(errors[:3])}")
                failed += 1
        except subprocess.TimeoutExpired:
            print(f"FAIL {test.name}: simulation timed out")
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
