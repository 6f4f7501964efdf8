[tasks]
prove
fault

[options]
prove: mode prove
prove: depth 3
fault: mode bmc
fault: depth 60

[engines]
prove: smtbmc bitwuzla
fault: smtbmc yices

[script]
read_slang -D FORMAL -I common kpd_ram_sp_stub.sv kpd_plan_cam_stub.sv kpd_plan_hash_stub.sv kpd_plan_visit.v kpd_plan_limits.v kpd_plan_list.v kpd_plan_pass2.v kpd_plan_props.sv --top kpd_plan_props
prep -top kpd_plan_props
setundef -undriven -anyseq
fault: chformal -remove c:h_*

[files]
kpd_ram_sp_stub.sv
kpd_plan_cam_stub.sv
kpd_plan_hash_stub.sv
../../rtl/plan/kpd_plan_visit.v
../../rtl/plan/kpd_plan_limits.v
../../rtl/plan/kpd_plan_list.v
../../rtl/plan/kpd_plan_pass2.v
kpd_plan_props.sv
common/kpd_defs.vh ../../rtl/common/kpd_defs.vh
