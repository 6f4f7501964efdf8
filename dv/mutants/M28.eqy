[gold]
read_verilog -sv -I rtl/common rtl/scl/kpd_scl_node.v wrap.v
prep -top M28_wrap
flatten

[gate]
read_verilog -sv -I rtl/common mutant/kpd_scl_node.v wrap.v
prep -top M28_wrap
flatten

# The node's own root kind differs for levels 10 to 15, so it is compared
# only after the wrapper's mask on the legal levels.
[match M28_wrap]
gold-nomatch u_node.root_spc,u_node.root_kind,node_root_kind

[strategy sat]
use sat
depth 3
