[tasks]
prove
bounded
fault

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 15
fault: mode bmc
fault: depth 24

[engines]
prove: abc pdr
bounded: abc bmc3
fault: abc bmc3

[script]
read_slang -D FORMAL -I ceq kpd_ceq_in_entry.v kpd_ceq_in_check.v kpd_ceq_in_frame.v kpd_ceq_in_bitmap.v kpd_ceq_in_out.v kpd_ceq_in.v kpd_ceq_ram_stub.sv kpd_ceq_pack.v kpd_ceq_settings.sv kpd_ceq_in_ref.sv kpd_ceq_datapath_stub.sv kpd_ceq_order_props.sv --top kpd_ceq_order_props
prep -top kpd_ceq_order_props
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
opt_clean

[files]
../../../rtl/ceq/kpd_ceq_in_entry.v
../../../rtl/ceq/kpd_ceq_in_check.v
../../../rtl/ceq/kpd_ceq_in_frame.v
../../../rtl/ceq/kpd_ceq_in_bitmap.v
../../../rtl/ceq/kpd_ceq_in_out.v
../../../rtl/ceq/kpd_ceq_in.v
kpd_ceq_ram_stub.sv
../../../rtl/ceq/kpd_ceq_pack.v
kpd_ceq_settings.sv
kpd_ceq_in_ref.sv
kpd_ceq_datapath_stub.sv
kpd_ceq_order_props.sv
ceq/kpd_ceq_defs.vh ../../../rtl/ceq/kpd_ceq_defs.vh
