merge/pcp_merge_pkg.sv
merge/pcp_merge_queue.sv
merge/pcp_merge_leaf.sv
merge/pcp_merge_node.sv
merge/pcp_merge_markers.sv
merge/pcp_merge.sv
