[tasks]
pass1
load

[options]
pass1: mode prove
pass1: timeout 3600
load: mode bmc
load: depth 3
load: expect fail

[engines]
pass1: abc pdr
load: smtbmc yices

[script]
read_verilog -sv -noblackbox -I common kpd_ram_sp_stub.sv kpd_plan_coreset.v kpd_plan_load.v kpd_plan_snapshot.v kpd_plan_qcl.v kpd_plan_window.v kpd_plan_pass1.v mutant_load.v mutant_pass1.v
prep
pass1: miter -equiv -flatten kpd_plan_pass1 kpd_plan_pass1_mutant miter
pass1: cd miter
pass1: connect -set gate.u_snapshot.img_rdata gold.u_snapshot.img_rdata
pass1: cd
load: miter -equiv -flatten kpd_plan_load kpd_plan_load_mutant miter
read_verilog -sv -formal miter_reset.sv
hierarchy -top miter_reset
prep -top miter_reset
flatten
memory_map
setundef -undriven -anyseq
opt -full
techmap
opt -fast
setundef -zero

[files]
kpd_ram_sp_stub.sv
kpd_plan_coreset.v
kpd_plan_load.v
kpd_plan_snapshot.v
kpd_plan_qcl.v
kpd_plan_window.v
kpd_plan_pass1.v
mutant_load.v
mutant_pass1.v
miter_reset.sv
common/kpd_defs.vh
