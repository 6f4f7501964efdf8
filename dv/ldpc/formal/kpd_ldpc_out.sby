[tasks]
prove
bounded
fault

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 18
fault: mode bmc
fault: depth 20

[engines]
prove: abc pdr
bounded: abc bmc3
fault: abc bmc3

[script]
read_slang -D FORMAL -I ldpc -I tables kpd_fifo.v kpd_ldpc_out_crc.v kpd_ldpc_out_gear.v kpd_ldpc_out_issue.v kpd_ldpc_out_pack.v kpd_ldpc_out_status.v kpd_ldpc_out.v kpd_ldpc_out_props.sv --top kpd_ldpc_out_props
prep -top kpd_ldpc_out_props
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
../../../rtl/common/kpd_fifo.v
../../../rtl/ldpc/kpd_ldpc_out_crc.v
../../../rtl/ldpc/kpd_ldpc_out_gear.v
../../../rtl/ldpc/kpd_ldpc_out_issue.v
../../../rtl/ldpc/kpd_ldpc_out_pack.v
../../../rtl/ldpc/kpd_ldpc_out_status.v
../../../rtl/ldpc/kpd_ldpc_out.v
kpd_ldpc_out_props.sv
ldpc/kpd_ldpc_defs.vh ../../../rtl/ldpc/kpd_ldpc_defs.vh
tables/kpd_ldpc_crc_24a.vh ../../../rtl/ldpc/tables/kpd_ldpc_crc_24a.vh
tables/kpd_ldpc_crc_24b.vh ../../../rtl/ldpc/tables/kpd_ldpc_crc_24b.vh
tables/kpd_ldpc_crc_16.vh ../../../rtl/ldpc/tables/kpd_ldpc_crc_16.vh
