[tasks]
bmc

[options]
mode bmc
depth 11
multiclock off

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_formal.sv --top pcp_merge_formal
prep -top pcp_merge_formal

[files]
../../../rtl/pkg/pcp_pkg.sv
../../../rtl/merge/pcp_merge_pkg.sv
../../../rtl/merge/pcp_merge_queue.sv
../../../rtl/merge/pcp_merge_leaf.sv
../../../rtl/merge/pcp_merge_node.sv
../../../rtl/merge/pcp_merge_markers.sv
../../../rtl/merge/pcp_merge.sv
pcp_merge_env.sv
pcp_merge_formal.sv
