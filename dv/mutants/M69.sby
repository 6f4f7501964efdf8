[tasks]
proof
strict

[options]
proof: mode prove
proof: depth 2
strict: mode bmc
strict: depth 4
strict: expect fail

[engines]
smtbmc bitwuzla

[script]
proof: read_slang -D MUTANT_M69 -I ldpc -I ldpc/tables kpd_ldpc_job_div.v kpd_ldpc_job_lift.v kpd_ldpc_job_derive.v kpd_ldpc_job.v mutant.v ldpc_job_miter.sv --top ldpc_job_miter
strict: read_slang -D MUTANT_M69 -D STRICT -I ldpc -I ldpc/tables kpd_ldpc_job_div.v kpd_ldpc_job_lift.v kpd_ldpc_job_derive.v kpd_ldpc_job.v mutant.v ldpc_job_miter.sv --top ldpc_job_miter
prep -top ldpc_job_miter
flatten
opt -full

[files]
kpd_ldpc_job_div.v
kpd_ldpc_job_lift.v
kpd_ldpc_job_derive.v
kpd_ldpc_job.v
mutant.v
ldpc_job_miter.sv
ldpc/kpd_ldpc_defs.vh
ldpc/tables/kpd_ldpc_lift_table.vh
