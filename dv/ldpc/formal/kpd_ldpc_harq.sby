[tasks]
prove
bounded
fault

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 14
fault: mode bmc
fault: depth 20

[engines]
prove: abc pdr
bounded: abc bmc3
fault: abc bmc3

[script]
read_slang -D FORMAL -I ldpc kpd_fifo.v kpd_ram_1r1w.v kpd_ldpc_harq_jobs.v kpd_ldpc_harq_read.v kpd_ldpc_harq_write.v kpd_ldpc_harq.v kpd_ldpc_harq_props.sv --top kpd_ldpc_harq_props
prep -top kpd_ldpc_harq_props
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
../../../rtl/common/kpd_fifo.v
../../../rtl/common/kpd_ram_1r1w.v
../../../rtl/ldpc/kpd_ldpc_harq_jobs.v
../../../rtl/ldpc/kpd_ldpc_harq_read.v
../../../rtl/ldpc/kpd_ldpc_harq_write.v
../../../rtl/ldpc/kpd_ldpc_harq.v
kpd_ldpc_harq_props.sv
ldpc/kpd_ldpc_defs.vh ../../../rtl/ldpc/kpd_ldpc_defs.vh
