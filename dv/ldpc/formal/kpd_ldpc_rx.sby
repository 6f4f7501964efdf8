[tasks]
prove
bounded
fault

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 16
fault: mode bmc
fault: depth 16

[engines]
prove: abc pdr
bounded: abc bmc3
fault: abc bmc3

[script]
read_slang -D FORMAL -I ldpc kpd_fifo.v kpd_ldpc_ram_sp_stub.sv kpd_ldpc_rx_bank.v kpd_ldpc_rx_buffer.v kpd_ldpc_rx_load.v kpd_ldpc_rx_merge.v kpd_ldpc_rx_pass.v kpd_ldpc_rx_split.v kpd_ldpc_rx_stream.v kpd_ldpc_rx.v kpd_ldpc_rx_props.sv --top kpd_ldpc_rx_props
prep -top kpd_ldpc_rx_props
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
../../../rtl/common/kpd_fifo.v
kpd_ldpc_ram_sp_stub.sv
../../../rtl/ldpc/kpd_ldpc_rx_bank.v
../../../rtl/ldpc/kpd_ldpc_rx_buffer.v
../../../rtl/ldpc/kpd_ldpc_rx_load.v
../../../rtl/ldpc/kpd_ldpc_rx_merge.v
../../../rtl/ldpc/kpd_ldpc_rx_pass.v
../../../rtl/ldpc/kpd_ldpc_rx_split.v
../../../rtl/ldpc/kpd_ldpc_rx_stream.v
../../../rtl/ldpc/kpd_ldpc_rx.v
kpd_ldpc_rx_props.sv
ldpc/kpd_ldpc_defs.vh ../../../rtl/ldpc/kpd_ldpc_defs.vh
