[tasks]
prove
fault

[options]
prove: mode prove
fault: mode bmc
fault: depth 20

[engines]
prove: abc pdr
fault: smtbmc yices

[script]
read_slang -D FORMAL -I common kpd_ram_sp_stub.sv kpd_fifo.v kpd_llrbuf_window.v kpd_llrbuf_gearbox.v kpd_llrbuf_bank.v kpd_llrbuf.v kpd_llrbuf_props.sv --top kpd_llrbuf_props
prep -top kpd_llrbuf_props
setundef -undriven -anyseq
memory_map
opt -full
fault: chformal -remove c:h_tracked

[files]
kpd_ram_sp_stub.sv
../../rtl/common/kpd_fifo.v
../../rtl/llrbuf/kpd_llrbuf_window.v
../../rtl/llrbuf/kpd_llrbuf_gearbox.v
../../rtl/llrbuf/kpd_llrbuf_bank.v
../../rtl/llrbuf/kpd_llrbuf.v
kpd_llrbuf_props.sv
common/kpd_defs.vh ../../rtl/common/kpd_defs.vh
