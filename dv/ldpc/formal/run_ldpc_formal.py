#!/usr/bin/env python3
"""Run the kpd_ldpc proofs and their planted faults, print one line per check."""
import argparse
import os
import re
import signal
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent

HARNESS_SBY = {
    "out": "kpd_ldpc_out.sby",
    "job": "kpd_ldpc_job.sby",
    "rx": "kpd_ldpc_rx.sby",
    "core": "kpd_ldpc_core.sby",
    "harq": "kpd_ldpc_harq.sby",
}

OUT_ALL = ["a_sts_counted", "a_sts_track", "a_sts_after_data", "a_tb_counted", "a_tb_bytes",
           "a_tb_keep"]
JOB_ALL = ["a_rx_command", "a_hq_command", "a_out_command", "a_job_complete"]
RX_ALL = ["a_states_legal", "a_states_step", "a_fill_owner", "a_pass_owner", "a_load_owner",
          "a_hand_owner", "a_in_order"]
CORE_ALL = ["a_read_clear", "a_owed_bound", "a_read_latest"]
HARQ_ALL = ["a_ar_burst", "a_aw_burst", "a_w_last", "a_reads_bound", "a_writes_bound",
            "a_buffer_bound", "a_rready", "a_read_after_write"]

# harness, task, kind, properties, one run per property. Every property is
# checked by BMC to the depth of its sby file. The prove runs close under
# abc pdr with only their own cone in the model.
PROOFS = [
    ("out", "bounded", "bounded (BMC depth 18, abc bmc3)", OUT_ALL, False),
    ("out", "prove", "unbounded (abc pdr)", ["a_tb_keep"], True),
    ("job", "bounded", "bounded (BMC depth 30, abc bmc3)", JOB_ALL, False),
    ("job", "prove", "unbounded (abc pdr)", JOB_ALL, True),
    ("rx", "bounded", "bounded (BMC depth 16, abc bmc3)", RX_ALL, False),
    ("core", "bounded", "bounded (BMC depth 20, abc bmc3)", CORE_ALL, False),
    ("harq", "bounded", "bounded (BMC depth 14, abc bmc3)", HARQ_ALL, False),
    ("harq", "prove", "unbounded (abc pdr)", ["a_ar_burst", "a_aw_burst", "a_rready"], True),
]

OUT_RTL = ["rtl/common/kpd_fifo.v", "rtl/ldpc/kpd_ldpc_out_crc.v", "rtl/ldpc/kpd_ldpc_out_gear.v",
           "rtl/ldpc/kpd_ldpc_out_issue.v", "rtl/ldpc/kpd_ldpc_out_pack.v",
           "rtl/ldpc/kpd_ldpc_out_status.v", "rtl/ldpc/kpd_ldpc_out.v"]
RX_RTL = ["rtl/common/kpd_fifo.v", "rtl/common/kpd_ram_sp.v", "rtl/ldpc/kpd_ldpc_rx_bank.v",
          "rtl/ldpc/kpd_ldpc_rx_buffer.v", "rtl/ldpc/kpd_ldpc_rx_load.v",
          "rtl/ldpc/kpd_ldpc_rx_merge.v", "rtl/ldpc/kpd_ldpc_rx_pass.v",
          "rtl/ldpc/kpd_ldpc_rx_split.v", "rtl/ldpc/kpd_ldpc_rx_stream.v", "rtl/ldpc/kpd_ldpc_rx.v"]
CORE_RTL = ["rtl/common/kpd_ram_1r1w.v", "rtl/ldpc/kpd_ldpc_core_rom.v",
            "rtl/ldpc/kpd_ldpc_core_shift.v", "rtl/ldpc/kpd_ldpc_core_cnu.v",
            "rtl/ldpc/kpd_ldpc_core_hd.v", "rtl/ldpc/kpd_ldpc_core_load.v",
            "rtl/ldpc/kpd_ldpc_core.v"]
HARQ_RTL = ["rtl/common/kpd_fifo.v", "rtl/common/kpd_ram_1r1w.v", "rtl/ldpc/kpd_ldpc_harq_jobs.v",
            "rtl/ldpc/kpd_ldpc_harq_read.v", "rtl/ldpc/kpd_ldpc_harq_write.v",
            "rtl/ldpc/kpd_ldpc_harq.v"]
FORMAL = "dv/ldpc/formal/"

ORDER = ["rx", "core", "out", "harq", "job"]

# Simulator benches: top, files, defines. They run at full size apart from
# the core, whose bench takes eight lanes so that both simulators build it
# in reasonable time.
SIM_BENCHES = {
    "out": ("tb_kpd_ldpc_out_props",
            OUT_RTL + [FORMAL + "kpd_ldpc_out_props.sv", FORMAL + "tb_kpd_ldpc_out_props.sv"], []),
    "job": ("tb_kpd_ldpc_job_props",
            [FORMAL + "kpd_ldpc_job_derive_stub.sv", "rtl/ldpc/kpd_ldpc_job.v",
             FORMAL + "kpd_ldpc_job_props.sv", FORMAL + "tb_kpd_ldpc_job_props.sv"], []),
    "rx": ("tb_kpd_ldpc_rx_props",
           RX_RTL + [FORMAL + "kpd_ldpc_rx_props.sv", FORMAL + "tb_kpd_ldpc_rx_props.sv"], []),
    "core": ("tb_kpd_ldpc_core_props",
             CORE_RTL + [FORMAL + "kpd_ldpc_core_props.sv", FORMAL + "tb_kpd_ldpc_core_props.sv"],
             ["-DKPD_LDPC_LANES=8"]),
    "harq": ("tb_kpd_ldpc_harq_props",
             HARQ_RTL + [FORMAL + "kpd_ldpc_harq_props.sv", FORMAL + "tb_kpd_ldpc_harq_props.sv"], []),
}

# Deliberate test bugs, each planted in a copy of one product file:
# name, harness, product file, text, replacement, property expected to fail
FAULTS = [
    ("out_status_overwrite", "out", "rtl/ldpc/kpd_ldpc_out_status.v",
     "assign post = head_valid & head_ready & (~sts_valid_reg | m_axis_sts_tready);",
     "assign post = head_valid & head_ready;", "a_sts_track"),
    ("out_status_before_data", "out", "rtl/ldpc/kpd_ldpc_out_status.v",
     "(head_decoded & rx_valid & hq_valid & (lasts_reg != {LASTS_W{1'b0}}));",
     "(head_decoded & rx_valid & hq_valid);", "a_sts_after_data"),
    ("out_tlast_late", "out", "rtl/ldpc/kpd_ldpc_out_pack.v",
     "assign send_last = tb_left <= WORD_BITS;", "assign send_last = tb_left < WORD_BITS;",
     "a_tb_bytes"),
    ("job_seq_base", "job", "rtl/ldpc/kpd_ldpc_job.v",
     "assign out_seq = job_seq_reg + out_index_reg[SEQ_W-1:0];",
     "assign out_seq = seq_reg + out_index_reg[SEQ_W-1:0];", "a_out_command"),
    ("job_harq_on_drop", "job", "rtl/ldpc/kpd_ldpc_job.v",
     "hq_busy_reg    <= match_reg && !error_reg;", "hq_busy_reg    <= match_reg;",
     "a_hq_command"),
    ("job_missing_own_tag", "job", "rtl/ldpc/kpd_ldpc_job.v",
     "missing_reg <= state_reg == ST_PAIR && !pair_take && pkt_valid && !own_tag && later_tag;",
     "missing_reg <= state_reg == ST_PAIR && !pair_take && pkt_valid && later_tag;",
     "a_out_command"),
    ("rx_fill_over_pending", "rx", "rtl/ldpc/kpd_ldpc_rx.v",
     "buf_done_reg[buffer] && !buf_pending[buffer] && !older_other_filling;",
     "buf_done_reg[buffer] && !older_other_filling;", "a_fill_owner"),
    ("rx_owner_core_0", "rx", "rtl/ldpc/kpd_ldpc_rx.v",
     "buf_owner_reg[buffer] <= offer_core_reg;", "buf_owner_reg[buffer] <= 1'b0;",
     "a_load_owner"),
    ("rx_hand_younger", "rx", "rtl/ldpc/kpd_ldpc_rx.v",
     "(!older_reg || (buf_state_reg[1] == BUF_LOAD) || buf_free[1]);",
     "1'b1;", "a_in_order"),
    ("core_stall_without_forward", "core", "rtl/ldpc/kpd_ldpc_core.v",
     "wire       col_ok  = (i_cnt == 2'd0) | ((i_cnt == 2'd1) & (fwd_ws | fwd_pws));",
     "wire       col_ok  = (i_cnt == 2'd0) | (i_cnt == 2'd1);", "a_read_clear"),
    ("core_forward_swap", "core", "rtl/ldpc/kpd_ldpc_core.v",
     "s1_fsel <= fwd_ws ? 2'd1 : fwd_pws ? 2'd2 : 2'd0;",
     "s1_fsel <= fwd_ws ? 2'd2 : fwd_pws ? 2'd1 : 2'd0;", "a_read_latest"),
    ("core_rotation_early", "core", "rtl/ldpc/kpd_ldpc_core.v",
     "if (ws_valid && ws_col == i_sb[6:0]) rot[i_sb] <= ws_s;",
     "if (ws_valid && ws_col == i_sb[6:0]) rot[i_sb] <= pws_s;", "a_read_latest"),
    ("harq_block_step", "harq", "rtl/ldpc/kpd_ldpc_harq_read.v",
     "BLOCK_STEP = BURST * 32;", "BLOCK_STEP = BURST * 16;", "a_ar_burst"),
    ("harq_wlast_record", "harq", "rtl/ldpc/kpd_ldpc_harq_write.v",
     "assign w_last = (w_beat_reg == record_len_reg[record_data_reg]);",
     "assign w_last = (w_beat_reg == record_len_reg[record_answer_reg]);", "a_w_last"),
    ("harq_nine_reads", "harq", "rtl/ldpc/kpd_ldpc_harq_read.v",
     "(outstanding_reg != READS[READS_W-1:0])", "(outstanding_reg != 4'd9)", "a_reads_bound"),
    ("harq_read_early", "harq", "rtl/ldpc/kpd_ldpc_harq_read.v",
     "assign job_clear = (retire_distance <= SLOTS[SEQ_W-1:0]);", "assign job_clear = 1'b1;",
     "a_read_after_write"),
    ("harq_buffer_overfill", "harq", "rtl/ldpc/kpd_ldpc_harq_read.v",
     "assign buffer_room = (free_reg >= {{(RESERVE_W - BURST_W) {1'b0}}, cursor_burst_reg});",
     "assign buffer_room = 1'b1;", "a_buffer_bound"),
]


# The rx proof runs with four words a bank in place of 50, which keeps
# the written bits of both buffers small. Ncb' of the proof is two words.
DEFS = "rtl/ldpc/kpd_ldpc_defs.vh"
REDUCED = {
    "rx": [("`define KPD_LDPC_BANK_DEPTH      50", "`define KPD_LDPC_BANK_DEPTH      4")],
}


def reduced_header(folder, harness):
    """Write the header with the sizes of the proof, return its path."""
    text = (ROOT / DEFS).read_text()
    for old, new in REDUCED[harness]:
        if text.count(old) != 1:
            return None
        text = text.replace(old, new)
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "kpd_ldpc_defs.vh"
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


def sby_with(harness, product, copy, folder, keep=None):
    """Write the sby file with absolute paths, the product file and header swapped.

    With keep, every assertion but that one is removed after prep, so the
    model holds only the cone of the property under test.
    """
    sby = HARNESS_SBY[harness]
    header = None
    if harness in REDUCED:
        header = reduced_header(folder / "reduced", harness)
        if header is None:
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
    folder.mkdir(parents=True, exist_ok=True)
    target = folder / sby
    target.write_text("\n".join(lines) + "\n")
    return target


def run_sby(sby_path, task, workdir, timeout):
    if workdir.exists():
        shutil.rmtree(workdir)
    start = time.monotonic()
    # sby runs in a process group of its own, so that a time-out also ends
    # the solvers it started
    proc = subprocess.Popen(["sby", "-f", "-d", str(workdir), str(sby_path), task],
                            cwd=sby_path.parent, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        log, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGTERM)
        log, _ = proc.communicate()
        log = (log or "") + "\nTIMEOUT\n"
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
    failed |= set(re.findall(r"Assert failed in \S+: ([ah]_\w+)", log))
    model = workdir / "model" / "design_prep.il"
    in_model = set()
    if model.exists():
        in_model = set(re.findall(r"cell \$assert \\([ah]_\w+)", model.read_text()))
    return status, elapsed, failed, in_model


def sim_plan(build):
    for name, (top, files, defines) in SIM_BENCHES.items():
        words = defines + [str(ROOT / f) for f in files]
        print(f"{name}|{top}|-|{' '.join(words)}")
    for fault in FAULTS:
        top, files, defines = SIM_BENCHES[fault[1]]
        copy = plant(fault, build / "planted" / fault[0])
        if copy is None:
            print(f"{fault[0]}|{top}|missing|")
            continue
        paths = defines + [str(copy) if f == fault[2] else str(ROOT / f) for f in files]
        print(f"{fault[0]}|{top}|{fault[5]}|{' '.join(paths)}")


def run_proof(job, build, timeout):
    _, name, task, kind, props, keep = job
    folder = build / "proofs" / (f"{name}_{task}_{keep}" if keep else f"{name}_{task}")
    sby_path = sby_with(name, None, None, folder, keep=keep)
    if sby_path is None:
        return [(False, f"FAIL {name}.{task}: reduced header not written, defaults not found "
                        f"in {DEFS}")], []
    status, elapsed, fails, in_model = run_sby(sby_path, task, folder / "run", timeout)
    lines, rows = [], []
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
    name, harness, product, _, _, expect = fault
    folder = build / "faults" / name
    label = f"fault {name}"
    copy = plant(fault, folder)
    if copy is None:
        return [(False, f"FAIL {label}: fault text not found once in {product}")], []
    sby_path = sby_with(harness, product, copy, folder, keep=expect)
    if sby_path is None:
        return [(False, f"FAIL {label}: reduced header not written")], []
    status, elapsed, fails, in_model = run_sby(sby_path, "fault", folder / "run", timeout)
    caught = status == "FAIL" and expect in fails
    row = (label, "bmc", "caught" if caught else "missed", f"{elapsed:.0f}")
    if expect not in in_model:
        return [(False, f"FAIL {label}: {expect} not in the proof model")], [row]
    if caught:
        return [(True, f"PASS {label}: caught by {expect} ({elapsed:.0f} s)")], [row]
    seen = ", ".join(sorted(fails)) or "nothing"
    return [(False, f"FAIL formal_ldpc_fault_{name}: {expect} not violated, status {status}, "
                    f"failed {seen} ({elapsed:.0f} s)")], [row]


def run_job(job, build, timeout):
    if job[0] == "proof":
        return run_proof(job, build, timeout)
    return run_fault(job[1], build, timeout)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "ldpc_formal"))
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=2, help="sby runs at the same time")
    parser.add_argument("--only", choices=["proofs", "faults"])
    parser.add_argument("--unit", choices=sorted(HARNESS_SBY),
                        help="only the proofs and faults of this harness")
    parser.add_argument("--sim-plan", action="store_true",
                        help="plant every fault and print the simulator runs")
    args = parser.parse_args()
    build = Path(args.build).resolve()

    if args.sim_plan:
        sim_plan(build)
        return 0

    jobs = []
    if args.only != "faults":
        for name, task, kind, props, each in PROOFS:
            if args.unit and name != args.unit:
                continue
            if each:
                jobs += [("proof", name, task, kind, [prop], prop) for prop in props]
            else:
                jobs.append(("proof", name, task, kind, props, None))
    if args.only != "proofs":
        jobs += [("fault", f) for f in FAULTS if not args.unit or f[1] == args.unit]

    # the longest harnesses first, so that the short runs fill the gaps
    jobs.sort(key=lambda job: ORDER.index(job[1] if job[0] == "proof" else job[1][1]))

    passed = failed = 0
    rows = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for lines, job_rows in pool.map(lambda job: run_job(job, build, args.timeout), jobs):
            for ok, line in lines:
                print(line, flush=True)
                passed += ok
                failed += not ok
            rows += job_rows

    build.mkdir(parents=True, exist_ok=True)
    (build / "results.txt").write_text("".join(" ".join(row) + "\n" for row in rows))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
