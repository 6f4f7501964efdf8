[tasks]
prove
bounded
fault

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 20
fault: mode bmc
fault: depth 22

[engines]
prove: abc pdr
bounded: abc bmc3
fault: abc bmc3

[script]
read_slang -D FORMAL -D KPD_LDPC_LANES=4 -I ldpc -I tables kpd_ldpc_ram_1r1w_stub.sv kpd_ldpc_core_rom.v kpd_ldpc_core_shift.v kpd_ldpc_core_cnu.v kpd_ldpc_core_hd.v kpd_ldpc_core_load.v kpd_ldpc_core.v kpd_ldpc_core_props.sv --top kpd_ldpc_core_props
prep -top kpd_ldpc_core_props
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
kpd_ldpc_ram_1r1w_stub.sv
../../../rtl/ldpc/kpd_ldpc_core_rom.v
../../../rtl/ldpc/kpd_ldpc_core_shift.v
../../../rtl/ldpc/kpd_ldpc_core_cnu.v
../../../rtl/ldpc/kpd_ldpc_core_hd.v
../../../rtl/ldpc/kpd_ldpc_core_load.v
../../../rtl/ldpc/kpd_ldpc_core.v
kpd_ldpc_core_props.sv
ldpc/kpd_ldpc_defs.vh ../../../rtl/ldpc/kpd_ldpc_defs.vh
tables/kpd_ldpc_core_tables.vh ../../../rtl/ldpc/tables/kpd_ldpc_core_tables.vh
tables/kpd_ldpc_lift_table.vh ../../../rtl/ldpc/tables/kpd_ldpc_lift_table.vh
