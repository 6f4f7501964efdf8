#!/bin/bash
# Planted faults of kpd_ldpc_out, each on a copy of the RTL, built and run on two
# random cases and the throughput case; a fault only counts as caught by a failing run
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
status=0
run() {
  name=$1; file=$2; from=$3; to=$4
  dir=build/ldpc_out/mutants/$name
  rm -rf $dir; mkdir -p $dir/rtl
  cp rtl/ldpc/kpd_ldpc_out*.v $dir/rtl/
  python3 - "$dir/rtl/$file" "$from" "$to" <<'PY' || { echo "FAIL mutant $name: text not found"; status=1; return; }
import re
import sys
p, a, b = sys.argv[1:]
s = open(p).read()
# runs of spaces may differ after formatting
pattern = r"\s+".join(re.escape(part) for part in a.split())
hits = re.findall(pattern, s)
assert len(hits) == 1, (p, a, len(hits))
open(p, 'w').write(re.sub(pattern, lambda match: b, s))
PY
  verilator --binary --timing --assert -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
    -Irtl/ldpc -Irtl/ldpc/tables -Irtl/common --top-module tb_kpd_ldpc_out -Mdir $dir/obj \
    rtl/common/kpd_fifo.v $dir/rtl/kpd_ldpc_out_crc.v $dir/rtl/kpd_ldpc_out_gear.v $dir/rtl/kpd_ldpc_out_issue.v $dir/rtl/kpd_ldpc_out_pack.v $dir/rtl/kpd_ldpc_out_status.v $dir/rtl/kpd_ldpc_out.v \
    dv/sva/kpd_ldpc_out_checker.sv dv/unit/ldpc_out/tb_kpd_ldpc_out.sv > $dir/build.log 2>&1 || { echo "FAIL mutant $name: build error"; status=1; return; }
  killed=0
  for seed in 1 2; do
    out=$($dir/obj/Vtb_kpd_ldpc_out +seed=$seed +case=build/ldpc_out/case_$seed 2>&1); rc=$?
    [ $rc -ne 0 ] && killed=1
    echo "$out" | grep -m3 -E "Assertion|FAIL|\%Error" | sed "s/^/  $name seed $seed: /"
  done
  out=$($dir/obj/Vtb_kpd_ldpc_out +perf +seed=1 +case=build/ldpc_out/case_perf 2>&1); [ $? -ne 0 ] && killed=1
  if [ $killed -eq 1 ]; then echo "KILLED $name"; else echo "SURVIVED $name"; status=1; fi
}
run gear_keeps_crc kpd_ldpc_out_issue.v "assign head_tb_bits    = head_cb_check ? (head_kprime - CB_CRC_BITS) : head_kprime;" "assign head_tb_bits    = head_kprime;"
run crc_no_mask kpd_ldpc_out_issue.v "assign s1_crc_mask  = ~({WORD{1'b1}} << s1_crc_bits_reg);" "assign s1_crc_mask  = {WORD{1'b1}};"
run no_hq_wait kpd_ldpc_out_status.v "(head_decoded & rx_valid & hq_valid &" "(head_decoded & rx_valid &"
run early_release kpd_ldpc_out_issue.v "release_reg <= rd_en_reg & {2{s0_cb_last_reg}};" "release_reg <= {issue_word & word_last & core_sel, issue_word & word_last & ~core_sel};"
run tb_crc_swap kpd_ldpc_out_pack.v "assign entry_tb_fail    = t3_crc24a_reg ? crc24a_fail : crc16_fail;" "assign entry_tb_fail    = t3_crc24a_reg ? crc16_fail : crc24a_fail;"
run no_last_wait kpd_ldpc_out_status.v "(lasts_reg != {LASTS_W{1'b0}})" "1'b1"
run iter_once kpd_ldpc_out_pack.v "iters_reg <= (t2_job_first_reg ? {ITERS_W{1'b0}} : iters_reg) +" "iters_reg <= {ITERS_W{1'b0}} +"
run slot_overrun kpd_ldpc_out_issue.v "assign data_room       = data_used_reg < DATA_LIMIT;" "assign data_room       = data_used_reg < DATA_LIMIT + 4'd2;"
run seq_ignored kpd_ldpc_out_issue.v "assign core_match[1]   = hd_valid[1] & (hd_seq[2*SEQ_W-1:SEQ_W] == head_seq);" "assign core_match[1]   = hd_valid[1];"
if [ $status -ne 0 ]; then echo "FAIL mutants-ldpc_out"; exit 1; fi
echo "PASS mutants-ldpc_out"
