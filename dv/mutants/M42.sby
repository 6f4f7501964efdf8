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
smtbmc bitwuzla

[script]
proof: read_slang -I ceq kpd_ceq_in_out.v mutant.v M42_miter.sv --top M42_miter
unmasked: read_slang -D UNMASKED -I ceq kpd_ceq_in_out.v mutant.v M42_miter.sv --top M42_miter
prep -top M42_miter
flatten
memory_map
opt -full

[files]
kpd_ceq_in_out.v
mutant.v
M42_miter.sv
ceq/kpd_ceq_defs.vh
