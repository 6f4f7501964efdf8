#!/usr/bin/env python3
"""Run the kpd_ceq proofs and their planted faults, print one line per check."""
import argparse
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent

IN_ALL = ["a_token_counted", "a_track_token", "a_group_next", "a_group_after", "a_token_form",
          "a_dmrs_request", "a_credit_bound", "a_credit_take", "a_credit_carry",
          "a_credit_exact"]
ORDER_ALL = ["a_fifo_bound", "a_out_track", "a_out_zero", "a_out_hold", "a_credit_bound",
             "a_credit_take", "a_credit_exact", "a_credit_drained"]

# name, sby file, task, kind, properties, one run per property. Every property
# is checked by BMC. The properties of the prove runs close under abc pdr with
# only their own cone in the model, the others do not within the time limit.
PROOFS = [
    ("in", "kpd_ceq_in.sby", "bounded", "bounded (BMC depth 14, abc bmc3)", IN_ALL, False),
    ("order", "kpd_ceq_order.sby", "bounded", "bounded (BMC depth 15, abc bmc3)", ORDER_ALL, False),
    ("in", "kpd_ceq_in.sby", "prove", "unbounded (abc pdr)",
     ["a_group_after", "a_token_form", "a_credit_take", "a_credit_carry"], True),
    ("order", "kpd_ceq_order.sby", "prove", "unbounded (abc pdr)",
     ["a_out_hold", "a_credit_take"], True),
]

DEFS = "rtl/ceq/kpd_ceq_defs.vh"
IN_RTL = ["rtl/ceq/kpd_ceq_in_entry.v", "rtl/ceq/kpd_ceq_in_check.v",
          "rtl/ceq/kpd_ceq_in_bitmap.v", "rtl/ceq/kpd_ceq_in_frame.v", "rtl/ceq/kpd_ceq_in_out.v",
          "rtl/ceq/kpd_ceq_in.v"]
PACK_RTL = "rtl/ceq/kpd_ceq_pack.v"
ENTRY_RTL = "rtl/ceq/kpd_ceq_in_entry.v"
FRAME_RTL = "rtl/ceq/kpd_ceq_in_frame.v"

# The proofs run with a smaller output FIFO and as many credits: address
# width for each harness.
FIFO_DEFAULT = ("`define KPD_CEQ_FIFO_DEPTH       128", "`define KPD_CEQ_FIFO_ADDR_W      7")
REDUCED_SBY = {"kpd_ceq_in.sby": 3, "kpd_ceq_order.sby": 3}

HARNESS = {
    "in": ["dv/ceq/formal/kpd_ceq_settings.sv", "dv/ceq/formal/kpd_ceq_in_ref.sv",
           "dv/ceq/formal/kpd_ceq_in_props.sv"],
    "order": ["dv/ceq/formal/kpd_ceq_settings.sv", "dv/ceq/formal/kpd_ceq_in_ref.sv",
              "dv/ceq/formal/kpd_ceq_datapath_stub.sv", "dv/ceq/formal/kpd_ceq_order_props.sv"],
}

# simulator benches: top and files, the same harnesses as the proofs
SIM_BENCHES = {
    "in": ("tb_kpd_ceq_in_props",
           IN_RTL + HARNESS["in"] + ["dv/ceq/formal/tb_kpd_ceq_in_props.sv"]),
    "order": ("tb_kpd_ceq_order_props",
              IN_RTL + ["rtl/common/kpd_ram_sp.v", PACK_RTL] + HARNESS["order"] +
              ["dv/ceq/formal/tb_kpd_ceq_order_props.sv"]),
}

# Deliberate test bugs, each planted in a copy of one product file:
# name, sby file, product file, text, replacement, property expected to fail
FAULTS = [
    ("in_credit_early", "kpd_ceq_in.sby", ENTRY_RTL,
     "localparam [CREDIT_W-1:0] CREDIT_MIN = 2;", "localparam [CREDIT_W-1:0] CREDIT_MIN = 1;",
     "a_credit_take"),
    ("in_copy_released", "kpd_ceq_in.sby", FRAME_RTL,
     "release_new = whole & ~f_copy;", "release_new = whole;", "a_token_counted"),
    ("order_rbuf_overfill", "kpd_ceq_order.sby", PACK_RTL,
     "assign can_skip = ram_empty & ~read_inflight_reg & (read_buffer_count_reg != READ_BUFFER_DEPTH);",
     "assign can_skip = ram_empty & ~read_inflight_reg;", "a_fifo_bound"),
    ("order_skip_reorder", "kpd_ceq_order.sby", PACK_RTL,
     "assign can_skip = ram_empty & ~read_inflight_reg & (read_buffer_count_reg != READ_BUFFER_DEPTH);",
     "assign can_skip = ~read_inflight_reg & (read_buffer_count_reg != READ_BUFFER_DEPTH);", "a_out_track"),
    ("order_close_credit_lost", "kpd_ceq_order.sby", PACK_RTL,
     "? eq_credit - started : 2'd0;",
     "? eq_credit - started - {1'b0, eq_tlast & ~eq_marker} : 2'd0;", "a_credit_drained"),
    ("order_wbuf_swap", "kpd_ceq_order.sby", PACK_RTL,
     "    if (emit_first) write_buffer_mem[write_buffer_wr_ptr_reg] <= first_entry;\n"
     "    if (emit_second) write_buffer_mem[write_buffer_wr_ptr_reg+2'd1] <= second_entry;",
     "    if (emit_first) write_buffer_mem[write_buffer_wr_ptr_reg+{1'b0, emit_second}] <= first_entry;\n"
     "    if (emit_second) write_buffer_mem[write_buffer_wr_ptr_reg] <= second_entry;", "a_out_track"),
]



def reduced_header(folder, addr_w):
    """Write the header with the FIFO of the proof, return its path."""
    text = (ROOT / DEFS).read_text()
    reduced = (f"`define KPD_CEQ_FIFO_DEPTH       {1 << addr_w}",
               f"`define KPD_CEQ_FIFO_ADDR_W      {addr_w}")
    for old, new in zip(FIFO_DEFAULT, reduced):
        if text.count(old) != 1:
            return None
        text = text.replace(old, new)
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "kpd_ceq_defs.vh"
    path.write_text(text)
    return path


def plant(fault, folder):
    """Copy the product file with the fault in it, return the copy's path."""
    _, _, product, text, replacement, _ = fault
    source = (ROOT / product).read_text()
    if source.count(text) != 1:
        return None
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / Path(product).name
    copy.write_text(source.replace(text, replacement))
    return copy


def sby_with(sby, product, copy, folder, keep=None):
    """Write the sby file with absolute paths, the product file and header swapped.

    With keep, every assertion but that one is removed after prep, so the
    model holds only the cone of the property under test.
    """
    header = reduced_header(folder / "reduced", REDUCED_SBY[sby]) if sby in REDUCED_SBY else None
    if sby in REDUCED_SBY and header is None:
        return None
    lines = []
    section = ""
    for line in (HERE / sby).read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            section = stripped
        elif section == "[script]" and keep and stripped.startswith("prep "):
            lines.append(line)
            line = f"chformal -assert -remove c:* c:{keep} %d"
        elif section == "[files]" and stripped:
            parts = stripped.split()
            path = (HERE / parts[-1]).resolve()
            if copy is not None and path == (ROOT / product).resolve():
                path = copy
            if header is not None and path == (ROOT / DEFS).resolve():
                path = header
            parts[-1] = str(path)
            line = " ".join(parts)
        lines.append(line)
    target = folder / sby
    folder.mkdir(parents=True, exist_ok=True)
    target.write_text("\n".join(lines) + "\n")
    return target


def run_sby(sby_path, task, workdir, timeout):
    if workdir.exists():
        shutil.rmtree(workdir)
    start = time.monotonic()
    try:
        result = subprocess.run(["sby", "-f", "-d", str(workdir), str(sby_path), task],
                                cwd=sby_path.parent, capture_output=True, text=True,
                                timeout=timeout)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired as expired:
        log = (expired.stdout or b"").decode(errors="replace") + "\nTIMEOUT\n"
    elapsed = time.monotonic() - start
    (workdir.parent / (workdir.name + ".log")).write_text(log)
    status = "ERROR"
    status_file = workdir / "status"
    if status_file.exists():
        words = status_file.read_text().split()
        status = words[0] if words else "ERROR"
    if "TIMEOUT" in log:
        status = "TIMEOUT"
    failed = set(re.findall(r"failed assertion \S+?\.([ah]_\w+)", log))
    model = workdir / "model" / "design_prep.il"
    in_model = set()
    if model.exists():
        in_model = set(re.findall(r"cell \$assert \\([ah]_\w+)", model.read_text()))
    return status, elapsed, failed, in_model


def sim_plan(build):
    for name, (top, files) in SIM_BENCHES.items():
        print(f"{name}|{top}|-|{' '.join(str(ROOT / f) for f in files)}")
    for fault in FAULTS:
        bench = fault[0].split("_")[0]
        top, files = SIM_BENCHES[bench]
        copy = plant(fault, build / "planted" / fault[0])
        if copy is None:
            print(f"{fault[0]}|{top}|missing|")
            continue
        paths = [copy if f == fault[2] else ROOT / f for f in files]
        print(f"{fault[0]}|{top}|{fault[5]}|{' '.join(str(p) for p in paths)}")


def run_proof(job, build, timeout):
    """One sby run of a proof, one line per property."""
    _, name, sby, task, kind, props, keep = job
    folder = build / "proofs" / (f"{name}_{task}_{keep}" if keep else f"{name}_{task}")
    sby_path = sby_with(sby, None, None, folder, keep=keep)
    if sby_path is None:
        return [(False, f"FAIL {name}.{task}: reduced header not written, defaults not found "
                        f"in {DEFS}")], []
    status, elapsed, fails, in_model = run_sby(sby_path, task, folder / "run", timeout)
    lines = []
    rows = []
    for prop in props:
        if prop not in in_model:
            why = "not in the proof model"
        elif status != "PASS":
            why = "counterexample" if prop in fails else f"proof {status.lower()}"
        else:
            why = ""
        label = f"{name}.{task}.{prop}"
        if why:
            lines.append((False, f"FAIL {label}: {why} ({kind}, {elapsed:.0f} s)"))
        else:
            lines.append((True, f"PASS {label} ({kind}, {elapsed:.0f} s)"))
        rows.append((label, kind, "fail" if why else "pass", f"{elapsed:.0f}"))
    return lines, rows


def run_fault(fault, build, timeout):
    """BMC on a planted copy, keeping only the property named for the fault."""
    name, sby, product, _, _, expect = fault
    folder = build / "faults" / name
    label = f"fault {name}"
    copy = plant(fault, folder)
    if copy is None:
        return [(False, f"FAIL {label}: fault text not found once in {product}")], []
    sby_path = sby_with(sby, product, copy, folder, keep=expect)
    if sby_path is None:
        return [(False, f"FAIL {label}: reduced header not written")], []
    status, elapsed, fails, in_model = run_sby(sby_path, "fault", folder / "run", timeout)
    row = (label, "bmc", "caught" if status == "FAIL" and expect in fails else "missed",
           f"{elapsed:.0f}")
    if expect not in in_model:
        return [(False, f"FAIL {label}: {expect} not in the proof model")], [row]
    if status == "FAIL" and expect in fails:
        return [(True, f"PASS {label}: caught by {expect} ({elapsed:.0f} s)")], [row]
    seen = ", ".join(sorted(fails)) or "nothing"
    return [(False, f"FAIL formal_ceq_fault_{name}: {expect} not violated, status {status}, "
                    f"failed {seen} ({elapsed:.0f} s)")], [row]


def run_job(job, build, timeout):
    if job[0] == "proof":
        return run_proof(job, build, timeout)
    return run_fault(job[1], build, timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "ceq_formal"))
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=2, help="sby runs at the same time")
    parser.add_argument("--only", choices=["proofs", "faults"])
    parser.add_argument("--unit", choices=sorted({p[0] for p in PROOFS}),
                        help="only the proofs of this harness and the faults named after it")
    parser.add_argument("--sim-plan", action="store_true",
                        help="plant every fault and print the simulator runs")
    args = parser.parse_args()
    build = Path(args.build)

    if args.sim_plan:
        sim_plan(build)
        return 0

    jobs = []
    if args.only != "faults":
        for name, sby, task, kind, props, each in PROOFS:
            if args.unit and name != args.unit:
                continue
            if each:
                for prop in props:
                    jobs.append(("proof", name, sby, task, kind, [prop], prop))
            else:
                jobs.append(("proof", name, sby, task, kind, props, None))
    if args.only != "proofs":
        for fault in FAULTS:
            if not args.unit or fault[0].startswith(args.unit + "_"):
                jobs.append(("fault", fault))

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = pool.map(lambda job: run_job(job, build, args.timeout), jobs)
        passed = failed = 0
        rows = []
        for lines, job_rows in results:
            for ok, line in lines:
                print(line, flush=True)
                if ok:
                    passed += 1
                else:
                    failed += 1
            rows += job_rows

    build.mkdir(parents=True, exist_ok=True)
    (build / "results.txt").write_text("".join(" ".join(row) + "\n" for row in rows))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
