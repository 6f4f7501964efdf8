[tasks]
proof
unmasked

[options]
proof: mode prove
proof: depth 3
unmasked: mode bmc
unmasked: depth 4
unmasked: expect fail

[engines]
smtbmc yices

[script]
proof: read_slang -I common kpd_ram_sp_stub.sv kpd_sched_age.v kpd_sched.v mutant.v M19_miter.sv --top M19_miter
unmasked: read_slang -D UNMASKED -I common kpd_ram_sp_stub.sv kpd_sched_age.v kpd_sched.v mutant.v M19_miter.sv --top M19_miter
prep -top M19_miter
flatten
memory_map
connect -set u_mutant.desc_rdata u_gold.desc_rdata
connect -set u_mutant.snap_rdata u_gold.snap_rdata
setundef -undriven -anyseq
opt -full

[files]
kpd_ram_sp_stub.sv
kpd_sched_age.v
kpd_sched.v
mutant.v
M19_miter.sv
common/kpd_defs.vh
