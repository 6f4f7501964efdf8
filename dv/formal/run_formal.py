#!/usr/bin/env python3
"""Run the formal proofs and the planted faults, print one line per check."""
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent

FIFO_PROPS = ["a_level_bound", "a_level_count", "a_valid_empty", "a_output_hold",
              "a_track_head"]
SCL_ALL = ["a_load_owned", "a_dispatch_full", "a_dispatch_order", "a_start_idle",
           "a_owner_busy", "a_owner_exclusive", "a_dispatch_prompt", "a_path_order",
           "a_path_eight", "a_path_hold"]
SCHED_ALL = ["a_release_live", "a_release_verdicts", "a_release_prompt", "a_cancel_zero",
             "a_issue_bound", "a_issue_order", "a_release_issued", "a_offer_crcq", "a_busy",
             "h_tracked"]
LLRBUF_ALL = ["a_bind_clean", "a_bind_single", "a_free_cause", "a_write_bound",
              "a_free_prompt", "a_publish_ready", "a_queue_live", "a_input_flows", "h_tracked"]
PLAN_ALL = ["a_count_limit", "a_commit_limit", "a_commit_whole", "a_set_order", "a_drop_final",
            "a_limit_value", "a_limit_request", "h_counts", "h_steps", "h_commit", "h_limit_idle",
            "h_limits"]
CRC_ALL = ["a_post_match", "a_post_once", "a_verdict_result", "a_result_beats",
           "a_track_result", "h_in_flight", "h_snapshot", "h_check", "h_queues"]

# name, sby file, task, kind, properties
PROOFS = [
    ("fifo", "kpd_fifo.sby", "prove", "unbounded (abc pdr)", FIFO_PROPS),
    ("scl", "kpd_scl.sby", "prove", "unbounded (k-induction, smtbmc yices)",
     SCL_ALL + ["h_buffers", "h_order", "h_decoders"]),
    ("sched", "kpd_sched.sby", "prove", "unbounded (abc pdr)", SCHED_ALL),
    ("llrbuf", "kpd_llrbuf.sby", "prove", "unbounded (abc pdr)", LLRBUF_ALL),
    ("crc", "kpd_crc.sby", "prove", "unbounded (k-induction, smtbmc yices)", CRC_ALL),
    ("plan", "kpd_plan.sby", "prove", "unbounded (k-induction, smtbmc bitwuzla)", PLAN_ALL),
]

FIFO_RTL = "rtl/common/kpd_fifo.v"
SCL_RTL = "rtl/scl/kpd_scl.v"
SCHED_RTL = "rtl/sched/kpd_sched.v"
LLRBUF_RTL = "rtl/llrbuf/kpd_llrbuf.v"
CRC_RTL = "rtl/crc/kpd_crc.v"
CRC_OUT_RTL = "rtl/crc/kpd_crc_out.v"
PLAN_LIST_RTL = "rtl/plan/kpd_plan_list.v"
PLAN_LIMITS_RTL = "rtl/plan/kpd_plan_limits.v"
PLAN_PASS2_RTL = "rtl/plan/kpd_plan_pass2.v"
PLAN_VISIT_RTL = "rtl/plan/kpd_plan_visit.v"
WINDOW_RTL = "rtl/llrbuf/kpd_llrbuf_window.v"

# simulator benches: top and files, the same harnesses as the proofs
SIM_BENCHES = {
    "fifo": ("tb_kpd_fifo_props",
             [FIFO_RTL, "dv/formal/kpd_fifo_props.sv", "dv/formal/tb_kpd_fifo_props.sv"]),
    "scl": ("tb_kpd_scl_props",
            [FIFO_RTL, SCL_RTL, "dv/formal/kpd_scl_dec_stub.sv", "dv/formal/kpd_scl_props.sv",
             "dv/formal/tb_kpd_scl_props.sv"]),
    "sched": ("tb_kpd_sched_props",
              ["rtl/common/kpd_ram_sp.v", "rtl/sched/kpd_sched_age.v", SCHED_RTL,
               "dv/formal/kpd_sched_props.sv", "dv/formal/tb_kpd_sched_props.sv"]),
    "llrbuf": ("tb_kpd_llrbuf_props",
               ["rtl/common/kpd_ram_sp.v", FIFO_RTL, WINDOW_RTL,
                "rtl/llrbuf/kpd_llrbuf_gearbox.v", "rtl/llrbuf/kpd_llrbuf_bank.v", LLRBUF_RTL,
                "dv/formal/kpd_llrbuf_props.sv", "dv/formal/tb_kpd_llrbuf_props.sv"]),
    "crc": ("tb_kpd_crc_props",
            ["rtl/common/kpd_ram_sp.v", FIFO_RTL, "dv/formal/kpd_crc_path_stub.sv", CRC_OUT_RTL,
             CRC_RTL, "dv/formal/kpd_crc_props.sv", "dv/formal/tb_kpd_crc_props.sv"]),
    "plan": ("tb_kpd_plan_props",
             ["rtl/common/kpd_ram_sp.v", "rtl/plan/kpd_plan_cam.v", "rtl/plan/kpd_plan_div.v",
              "rtl/plan/kpd_plan_modmul.v", "rtl/plan/kpd_plan_hash.v", PLAN_VISIT_RTL,
              PLAN_LIMITS_RTL, PLAN_LIST_RTL, PLAN_PASS2_RTL, "dv/formal/kpd_plan_props.sv",
              "dv/formal/tb_kpd_plan_props.sv"]),
}

# name, sby file, product file, text, replacement, property expected to fail
FAULTS = [
    ("fifo_overfill", "kpd_fifo.sby", FIFO_RTL,
     "assign s_ready = (count_reg != DEPTH[DEPTH_W:0]);", "assign s_ready = 1'b1;",
     "a_level_bound"),
    ("fifo_count_both", "kpd_fifo.sby", FIFO_RTL,
     "else if (pop & ~push) count_reg", "else if (pop) count_reg", "a_level_count"),
    ("fifo_valid_late", "kpd_fifo.sby", FIFO_RTL,
     "assign m_valid = (count_reg != {(DEPTH_W + 1) {1'b0}});",
     "assign m_valid = (count_reg > 1);", "a_valid_empty"),
    ("fifo_write_full", "kpd_fifo.sby", FIFO_RTL,
     "if (push) mem[wr_ptr_reg] <= s_data;", "if (s_valid) mem[wr_ptr_reg] <= s_data;",
     "a_output_hold"),
    ("fifo_read_skip", "kpd_fifo.sby", FIFO_RTL,
     "if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;",
     "if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1 + (count_reg == 3'd3);", "a_track_head"),
    ("scl_load_first", "kpd_scl.sby", SCL_RTL,
     "if (buf_free[free_index]) first_free", "if (1'b1) first_free", "a_load_owned"),
    ("scl_queue_first", "kpd_scl.sby", SCL_RTL,
     ".s_valid(accept & s_last),", ".s_valid(accept & s_first),", "a_dispatch_full"),
    ("scl_queue_skip", "kpd_scl.sby", SCL_RTL,
     ".s_data (load_target),", ".s_data (load_target + (s_seq[1:0] == 2'd2)),",
     "a_dispatch_order"),
    ("scl_start_busy", "kpd_scl.sby", SCL_RTL,
     "assign start   = dispatch & (idle_pick == decoder);",
     "assign start   = full_valid & order_ready & (idle_pick == decoder);", "a_start_idle"),
    ("scl_busy_unmarked", "kpd_scl.sby", SCL_RTL,
     "buf_state_reg[2*buffer+:2] <= BS_BUSY;", "buf_state_reg[2*buffer+:2] <= BS_FULL;",
     "a_owner_busy"),
    ("scl_buffer_copied", "kpd_scl.sby", SCL_RTL,
     "if (start) dec_buf_reg[decoder*BUF_W+:BUF_W] <= full_buf;",
     ("if (start) dec_buf_reg[decoder*BUF_W+:BUF_W] <= (decoder == 1 && "
      "buf_state_reg[2*dec_buf_reg[0+:BUF_W]+:2] == BS_BUSY && !dec_release[0]) ? dec_buf_reg[0+:BUF_W] : full_buf;"),
     "a_owner_exclusive"),
    ("scl_wait_both", "kpd_scl.sby", SCL_RTL,
     "assign dispatch = full_valid & (|dec_idle) & order_ready;",
     "assign dispatch = full_valid & (&dec_idle) & order_ready;", "a_dispatch_prompt"),
    ("scl_order_swap", "kpd_scl.sby", SCL_RTL,
     ".s_data (idle_pick),", ".s_data (~idle_pick),", "a_path_order"),
    ("scl_last_any", "kpd_scl.sby", SCL_RTL,
     "assign m_last = dec_m_last[order_head];", "assign m_last = |dec_m_last;",
     "a_path_eight"),
    ("scl_ready_ignored", "kpd_scl.sby", SCL_RTL,
     "assign dec_m_ready[decoder] = m_ready & order_valid",
     "assign dec_m_ready[decoder] = order_valid", "a_path_hold"),
    ("sched_release_twice", "kpd_sched.sby", SCHED_RTL,
     "committed_reg[ctx]  <= 1'b0;", "committed_reg[ctx]  <= committed_reg[ctx];",
     "a_release_live"),
    ("sched_release_open", "kpd_sched.sby", SCHED_RTL,
     "(closed_reg[ctx] & (verdicts_reg[ctx] == total_reg[ctx]))",
     "(verdicts_reg[ctx] == total_reg[ctx])", "a_release_verdicts"),
    ("sched_release_lost", "kpd_sched.sby", SCHED_RTL,
     "release_valid_reg <= release_any;", "release_valid_reg <= release_any & ~cancel_valid_reg;",
     "a_release_prompt"),
    ("sched_cancel_c_only", "kpd_sched.sby", SCHED_RTL,
     "cancel_valid_reg  <= commit_fire & commit_zero;",
     "cancel_valid_reg  <= commit_fire & (s_commit_c_count == 7'd0);", "a_cancel_zero"),
    ("sched_issue_extra", "kpd_sched.sby", SCHED_RTL,
     "pending[ctx] = committed_reg[ctx] & (issued_reg[ctx] != total_reg[ctx]);",
     "pending[ctx] = committed_reg[ctx] & (issued_reg[ctx] != total_reg[ctx] + 1'b1);",
     "a_issue_bound"),
    ("sched_entry_skip", "kpd_sched.sby", SCHED_RTL,
     "if (sel_in_c_list) c_issued_reg[ctx] <= c_issued_reg[ctx] + 1'b1;",
     "if (sel_in_c_list) c_issued_reg[ctx] <= c_issued_reg[ctx] + 2'd2;", "a_issue_order"),
    ("sched_release_c_only", "kpd_sched.sby", SCHED_RTL,
     "(closed_reg[ctx] & (verdicts_reg[ctx] == total_reg[ctx]))",
     "(closed_reg[ctx] & (verdicts_reg[ctx] == c_count_reg[ctx]))", "a_release_issued"),
    ("sched_offer_full", "kpd_sched.sby", SCHED_RTL,
     "ST_JOB_WAIT:   if (!crcq_full) state_next = ST_JOB_OFFER;",
     "ST_JOB_WAIT:   state_next = ST_JOB_OFFER;", "a_offer_crcq"),
    ("sched_busy_both", "kpd_sched.sby", SCHED_RTL,
     "else if (verdict_valid & ~job_fire) outstanding_reg",
     "else if (verdict_valid) outstanding_reg", "a_busy"),
    ("llrbuf_bind_open", "kpd_llrbuf.sby", LLRBUF_RTL,
     "if (!buf_alloc_reg[index]) free_buf", "if (!buf_alloc_reg[index] | !buf_closed_reg[index]) free_buf",
     "a_bind_clean"),
    ("llrbuf_bind_full", "kpd_llrbuf.sby", LLRBUF_RTL,
     "assign free_any = ~&buf_alloc_reg;", "assign free_any = 1'b1;", "a_bind_clean"),
    ("llrbuf_head_moves", "kpd_llrbuf.sby", LLRBUF_RTL,
     "head_buf_reg[cell_index]   <= accept_buf;", "head_buf_reg[cell_index]   <= free_buf;",
     "a_bind_single"),
    ("llrbuf_free_open", "kpd_llrbuf.sby", LLRBUF_RTL,
     "(buf_closed_reg[bank] | close_this) & (buf_rel_reg[bank] | rel_this)",
     "(buf_rel_reg[bank] | rel_this)", "a_free_cause"),
    ("llrbuf_kill_late", "kpd_llrbuf.sby", LLRBUF_RTL,
     "assign s2_beat = s2_valid_reg & ~s2_kill;", "assign s2_beat = s2_valid_reg;",
     "a_write_bound"),
    ("llrbuf_release_lost", "kpd_llrbuf.sby", LLRBUF_RTL,
     "buf_rel_reg[bank]    <= buf_rel_reg[bank] | rel_this;",
     "buf_rel_reg[bank]    <= buf_rel_reg[bank];", "a_free_prompt"),
    ("crc_check_no_crc", "kpd_crc.sby", CRC_RTL,
     "if (rnti_usable_reg[item] && path_syndrome[23:16] == 8'd0 &&",
     "if (rnti_usable_reg[item] &&", "a_post_match"),
    ("crc_check_any_type", "kpd_crc.sby", CRC_RTL,
     "rnti_usable_reg[item] <= rnti_valid_reg[item] & desc_types[rnti_type_reg[item*TYPE_W+:TYPE_W]];",
     "rnti_usable_reg[item] <= rnti_valid_reg[item];", "a_post_match"),
    ("crc_push_twice", "kpd_crc.sby", CRC_RTL,
     "assign result_push = (state_reg == S_PUSH) & winner_reg & result_ready;",
     "assign result_push = ((state_reg == S_PUSH) | (state_reg == S_FINISH)) & winner_reg & result_ready;",
     "a_post_once"),
    ("crc_push_valid", "kpd_crc.sby", CRC_RTL,
     "assign result_push = (state_reg == S_PUSH) & winner_reg & result_ready;",
     "assign result_push = (state_reg == S_PUSH) & winner_reg & result_valid;",
     "a_verdict_result"),
    ("crc_out_header_lost", "kpd_crc.sby", CRC_OUT_RTL,
     "if (load) data_reg <= {{(SET_W - ENTRY_W) {1'b0}}, s_data};",
     "if (load) data_reg <= {{(SET_W - ENTRY_W + 64) {1'b0}}, s_data[ENTRY_W-1:64]};",
     "a_track_result"),
    ("plan_limit_past", "kpd_plan.sby", PLAN_LIST_RTL,
     "if (dec_count_reg == {1'b0, m_limit}) begin",
     "if (dec_count_reg == {1'b0, m_limit} + 7'd1) begin", "a_count_limit"),
    ("plan_commit_extra", "kpd_plan.sby", PLAN_LIST_RTL,
     "m_commit_c_count <= c_count_reg[commit_reg*7+:7];",
     "m_commit_c_count <= c_count_reg[commit_reg*7+:7] + 7'd1;", "a_commit_whole"),
    ("plan_drop_continues", "kpd_plan.sby", PLAN_PASS2_RTL,
     "state_reg <= S_DROP;", "state_reg <= S_OCC;", "a_drop_final"),
    ("plan_uss_first", "kpd_plan.sby", PLAN_VISIT_RTL,
     "visit_uss = (visit >= 5'd10);", "visit_uss = (visit < 5'd10);", "a_set_order"),
    ("plan_quotient_raises", "kpd_plan.sby", PLAN_LIMITS_RTL,
     "if (div_quotient < {28'd0, m_limit}) m_limit <= div_quotient[5:0];",
     "m_limit <= div_quotient[5:0];", "a_limit_value"),
    ("plan_sum_three", "kpd_plan.sby", PLAN_LIMITS_RTL,
     " + {2'd0, cfg_n_cells[15:12]};", ";", "a_limit_request"),
    ("llrbuf_publish_any", "kpd_llrbuf.sby", WINDOW_RTL,
     "assign busy = valid_reg[push_ctx];", "assign busy = |valid_reg;", "a_publish_ready"),
    ("llrbuf_cancel_kept", "kpd_llrbuf.sby", WINDOW_RTL,
     "end else if (cancel_hit[entry] | pop_this) begin", "end else if (pop_this) begin",
     "a_queue_live"),
    ("llrbuf_cancel_holds", "kpd_llrbuf.sby", LLRBUF_RTL,
     "assign act_accept = in_valid & cur_in_head & (cur_bound | free_any);",
     "assign act_accept = in_valid & ~cancel_valid & cur_in_head & (cur_bound | free_any);",
     "a_input_flows"),
]


def plant(fault, folder):
    """Copy the product file with the fault in it, return the copy's path."""
    name, _, product, text, replacement, _ = fault
    source = (ROOT / product).read_text()
    if source.count(text) != 1:
        return None
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / Path(product).name
    copy.write_text(source.replace(text, replacement))
    return copy


def sby_with(sby, product, copy, folder):
    """Write the sby file with absolute paths and the product file swapped."""
    lines = []
    section = ""
    for line in (HERE / sby).read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            section = stripped
        elif section == "[files]" and stripped:
            parts = stripped.split()
            path = (HERE / parts[-1]).resolve()
            if copy is not None and path == (ROOT / product).resolve():
                path = copy
            parts[-1] = str(path)
            line = " ".join(parts)
        lines.append(line)
    target = folder / sby
    target.write_text("\n".join(lines) + "\n")
    return target


# Harnesses whose fault runs keep only the property named for the fault.
# With every property checked at every step the BMC of these did not finish.
SOLO_SBY = {"kpd_plan.sby", "kpd_crc.sby"}


def keep_only(sby_path, prop):
    """Make the fault task of a written sby file check one property."""
    text = sby_path.read_text().replace(
        "fault: chformal -remove c:h_*",
        f"fault: chformal -remove c:a_* c:h_* %u c:{prop} %d")
    sby_path.write_text(text)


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--timeout", type=int, default=540)
    parser.add_argument("--only", choices=["proofs", "faults"])
    parser.add_argument("--prefix", default="", help="faults whose name starts with this")
    parser.add_argument("--unit", choices=sorted({p[0] for p in PROOFS}),
                        help="only the proofs of this harness and the faults named after it")
    parser.add_argument("--plant", metavar="FAULT", help="only write the faulty copy")
    parser.add_argument("--sim-plan", action="store_true",
                        help="plant every fault and print the simulator runs")
    args = parser.parse_args()
    build = Path(args.build)

    if args.sim_plan:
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
        return 0
    if args.plant:
        fault = next((f for f in FAULTS if f[0] == args.plant), None)
        copy = plant(fault, build / "planted" / args.plant) if fault else None
        if copy is None:
            print(f"FAIL plant {args.plant}: fault text not found once in the product")
            return 1
        print(copy)
        return 0

    passed = failed = 0
    rows = []

    if args.only != "faults":
        for name, sby, task, kind, props in PROOFS:
            if args.unit and name != args.unit:
                continue
            folder = build / "proofs"
            folder.mkdir(parents=True, exist_ok=True)
            sby_path = sby_with(sby, None, None, folder)
            status, elapsed, fails, in_model = run_sby(sby_path, task,
                                                       folder / f"{name}_{task}", args.timeout)
            for prop in props:
                if prop not in in_model:
                    why = "not in the proof model"
                elif status != "PASS":
                    why = "counterexample" if prop in fails else f"proof {status.lower()}"
                else:
                    why = ""
                label = f"{name}.{task}.{prop}"
                if why:
                    failed += 1
                    print(f"FAIL {label}: {why} ({kind}, {elapsed:.0f} s)")
                else:
                    passed += 1
                    print(f"PASS {label} ({kind}, {elapsed:.0f} s)")
                rows.append((label, kind, "fail" if why else "pass", f"{elapsed:.0f}"))

    if args.only != "proofs":
        for fault in [f for f in FAULTS if f[0].startswith(args.prefix)
                      and (not args.unit or f[0].startswith(args.unit + "_"))]:
            name, sby, product, _, _, expect = fault
            folder = build / "faults" / name
            copy = plant(fault, folder)
            label = f"fault {name}"
            if copy is None:
                failed += 1
                print(f"FAIL {label}: fault text not found once in {product}")
                continue
            sby_path = sby_with(sby, product, copy, folder)
            if sby in SOLO_SBY:
                keep_only(sby_path, expect)
            status, elapsed, fails, _ = run_sby(sby_path, "fault", folder / "run", args.timeout)
            if status == "FAIL" and expect in fails:
                passed += 1
                print(f"PASS {label}: caught by {expect} ({elapsed:.0f} s)")
            else:
                failed += 1
                seen = ", ".join(sorted(fails)) or "nothing"
                print(f"FAIL {label}: {expect} not violated, status {status}, failed {seen}")

    (build / "results.txt").write_text("".join(" ".join(row) + "\n" for row in rows))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
