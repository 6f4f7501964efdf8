[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I common kpd_plan_coreset.v kpd_plan_load.v mutant.v M08_miter.sv --top M08_miter
prep -top M08_miter
flatten
memory_map
opt -full

[files]
kpd_plan_coreset.v
kpd_plan_load.v
mutant.v
M08_miter.sv
common/kpd_defs.vh
