[tasks]
start
bounded
fault

[options]
start: mode prove
bounded: mode bmc
bounded: depth 30
fault: mode bmc
fault: depth 24

[engines]
start: abc pdr
bounded: smtbmc bitwuzla
fault: smtbmc yices

[script]
read_slang -D FORMAL -I common kpd_fifo.v kpd_scl.v kpd_scl_dec_stub.sv kpd_scl_props.sv --top kpd_scl_props
prep -top kpd_scl_props
start: chformal -remove c:a_load_owned c:a_dispatch_full c:a_dispatch_order c:a_owner_busy
start: chformal -remove c:a_owner_exclusive c:a_dispatch_prompt c:a_path_order c:a_path_eight c:a_path_hold

[files]
../../rtl/common/kpd_fifo.v
../../rtl/scl/kpd_scl.v
kpd_scl_dec_stub.sv
kpd_scl_props.sv
common/kpd_defs.vh ../../rtl/common/kpd_defs.vh
