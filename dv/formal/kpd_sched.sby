[tasks]
prove
fault

[options]
prove: mode prove
fault: mode bmc
fault: depth 32

[engines]
prove: abc pdr
fault: smtbmc yices

[script]
read_slang -D FORMAL -I common kpd_ram_sp_stub.sv kpd_sched_age.v kpd_sched.v kpd_sched_props.sv --top kpd_sched_props
prep -top kpd_sched_props
setundef -undriven -anyseq
memory_map
opt -full
fault: chformal -remove c:h_tracked

[files]
kpd_ram_sp_stub.sv
../../rtl/sched/kpd_sched_age.v
../../rtl/sched/kpd_sched.v
kpd_sched_props.sv
common/kpd_defs.vh ../../rtl/common/kpd_defs.vh
