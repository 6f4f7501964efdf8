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
read_slang -D FORMAL kpd_fifo.v kpd_fifo_props.sv --top kpd_fifo_props
prep -top kpd_fifo_props

[files]
../../rtl/common/kpd_fifo.v
kpd_fifo_props.sv
