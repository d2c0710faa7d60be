[tasks]
progress
invariant

[options]
progress: mode bmc
progress: depth 17
invariant: mode bmc
invariant: depth 5
multiclock off

[engines]
abc bmc3

[script]
progress: read_slang -D SYNTHESIS -D START_FREE pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
invariant: read_slang -D SYNTHESIS pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
prep -top pcp_merge_progress_formal

[files]
../../../rtl/pkg/pcp_pkg.sv
../../../rtl/merge/pcp_merge_pkg.sv
../../../rtl/merge/pcp_merge_queue.sv
../../../rtl/merge/pcp_merge_leaf.sv
../../../rtl/merge/pcp_merge_node.sv
../../../rtl/merge/pcp_merge.sv
pcp_merge_env.sv
pcp_merge_progress_formal.sv
