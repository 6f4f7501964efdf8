[tasks]
prove
fault

[options]
prove: mode prove
prove: depth 3
fault: mode bmc
fault: depth 24

[engines]
prove: smtbmc yices
fault: smtbmc yices

[script]
read_slang -D FORMAL -I common kpd_fifo.v kpd_scl.v kpd_scl_dec_stub.sv kpd_scl_props.sv --top kpd_scl_props
prep -top kpd_scl_props
fault: chformal -remove c:h_*

[files]
../../rtl/common/kpd_fifo.v
../../rtl/scl/kpd_scl.v
kpd_scl_dec_stub.sv
kpd_scl_props.sv
common/kpd_defs.vh ../../rtl/common/kpd_defs.vh
