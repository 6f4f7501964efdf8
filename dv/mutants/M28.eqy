[gold]
read_verilog -sv -I rtl/common rtl/scl/kpd_scl_node.v wrap.v
prep -top M28_wrap

[gate]
read_verilog -sv -I rtl/common mutant/kpd_scl_node.v wrap.v
prep -top M28_wrap

[strategy sat]
use sat
depth 3
