[tasks]
prove
bounded
fault

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 30
fault: mode bmc
fault: depth 30

[engines]
prove: abc pdr
bounded: abc bmc3
fault: abc bmc3

[script]
read_slang -D FORMAL -I ldpc kpd_ldpc_job_derive_stub.sv kpd_ldpc_job.v kpd_ldpc_job_props.sv --top kpd_ldpc_job_props
prep -top kpd_ldpc_job_props
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
kpd_ldpc_job_derive_stub.sv
../../../rtl/ldpc/kpd_ldpc_job.v
kpd_ldpc_job_props.sv
ldpc/kpd_ldpc_defs.vh ../../../rtl/ldpc/kpd_ldpc_defs.vh
