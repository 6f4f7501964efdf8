[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I ceq kpd_ceq_eq.v mutant.v ceq_eq_miter.sv --top ceq_eq_miter
prep -top ceq_eq_miter
flatten
memory_map
opt -full

[files]
kpd_ceq_eq.v
mutant.v
ceq_eq_miter.sv
ceq/kpd_ceq_defs.vh
