[tasks]
proof
strict

[options]
proof: mode prove
proof: depth 3
strict: mode bmc
strict: depth 4
strict: expect fail

[engines]
smtbmc yices

[script]
proof: read_slang -D MUTANT_M38 -I ceq kpd_ceq_in_entry.v mutant.v ceq_entry_miter.sv --top ceq_entry_miter
strict: read_slang -D MUTANT_M38 -D STRICT -I ceq kpd_ceq_in_entry.v mutant.v ceq_entry_miter.sv --top ceq_entry_miter
prep -top ceq_entry_miter
flatten
memory_map
opt -full

[files]
kpd_ceq_in_entry.v
mutant.v
ceq_entry_miter.sv
ceq/kpd_ceq_defs.vh
