[tasks]
prove
fault

[options]
prove: mode prove
prove: depth 3
fault: mode bmc
fault: depth 50

[engines]
prove: smtbmc yices
fault: smtbmc yices

[script]
read_slang -D FORMAL -I common -I tables kpd_fifo.v kpd_ram_sp_stub.sv kpd_crc_path_stub.sv kpd_crc_out.v kpd_crc.v kpd_crc_props.sv --top kpd_crc_props
prep -top kpd_crc_props
setundef -undriven -anyseq
memory_map
opt -full
fault: chformal -remove c:h_*

[files]
../../rtl/common/kpd_fifo.v
kpd_ram_sp_stub.sv
kpd_crc_path_stub.sv
../../rtl/crc/kpd_crc_out.v
../../rtl/crc/kpd_crc.v
kpd_crc_props.sv
common/kpd_defs.vh ../../rtl/common/kpd_defs.vh
tables/kpd_tab_crc.vh ../../rtl/tables/kpd_tab_crc.vh
tables/kpd_tab_ilv.vh ../../rtl/tables/kpd_tab_ilv.vh
