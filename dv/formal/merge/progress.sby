[tasks]
progress
stale
invariant
reach
lemmas
parts
deep

[options]
progress: mode bmc
progress: depth 17
stale: mode bmc
stale: depth 9
invariant: mode prove
invariant: depth 3
reach: mode bmc
reach: depth 5
lemmas: mode bmc
lemmas: depth 2
parts: mode bmc
parts: depth 2
deep: mode bmc
deep: depth 2
multiclock off

[engines]
progress: abc bmc3
stale: abc bmc3
invariant: smtbmc yices
reach: abc bmc3
lemmas: abc bmc3 -c
parts: abc bmc3 -c
deep: abc bmc3 -c

[script]
progress: read_slang -D SYNTHESIS -D START_FREE pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
stale: read_slang -D SYNTHESIS -D START_FREE -D PART_STALE pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
invariant: read_slang -D SYNTHESIS pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
lemmas: read_slang -D SYNTHESIS -D ORDER_LEMMAS -D ORDER_STEP pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
parts: read_slang -D SYNTHESIS -D ORDER_LEMMAS -D ORDER_STEP pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
deep: read_slang -D SYNTHESIS -D ORDER_LEMMAS -D ORDER_STEP pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
reach: read_slang -D SYNTHESIS pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
prep -top pcp_merge_progress_formal
invariant: chformal -remove */a_sorted */a_heap */a_frontier */a_stale
reach: chformal -remove */a_* */a_sorted %d */a_heap %d */a_frontier %d */a_stale %d
lemmas: chformal -remove */a_ahead */a_cand */a_deep */a_frontier */a_future_bound */a_heap */a_held_bound */a_out */a_stale */a_taken
parts: chformal -remove */a_ahead */a_cand */a_deep */a_frontier */a_future_bound */a_heap */a_held_bound */a_out */a_stale */a_taken
deep: chformal -remove */a_ahead */a_cand */a_deep */a_frontier */a_future_bound */a_heap */a_held_bound */a_out */a_stale */a_taken
lemmas: chformal -remove */g_*_part* */a_bound_shape
parts: chformal -remove */g_deep_part*
parts: chformal -assert2assume */a_counts */a_floor */a_guard */a_mark */a_newest */a_pending */a_promise */a_sorted */a_stale_horizon */a_stale_lead */a_window
deep: chformal -assert2assume */a_counts */a_floor */a_guard */a_mark */a_newest */a_pending */a_promise */a_sorted */a_stale_horizon */a_stale_lead */a_window
deep: chformal -assert2assume */g_node_part* */g_sector_part* */g_taken_part* */a_bound_shape

[files]
../../../rtl/merge/pcp_merge_pkg.sv
../../../rtl/merge/pcp_merge_queue.sv
../../../rtl/merge/pcp_merge_leaf.sv
../../../rtl/merge/pcp_merge_node.sv
../../../rtl/merge/pcp_merge_markers.sv
../../../rtl/merge/pcp_merge.sv
pcp_merge_env.sv
pcp_merge_progress_formal.sv

[file pcp_pkg.sv]
--pycode-begin--
# Stamps are cut to 8 bits, with the first time mark at 32. Every time the
# harnesses use then lies less than half the range after all ones.
text = open("../../../rtl/pkg/pcp_pkg.sv").read()
cuts = [
    (r"localparam int TIME_W = 48;", "localparam int TIME_W = 8;"),
    (r"localparam time_t TIME_MARK_PERIOD = 48'd250_000_000;", "localparam time_t TIME_MARK_PERIOD = 8'd32;"),
    (r"localparam time_t TIME_HALF = 48'h8000_0000_0000;", "localparam time_t TIME_HALF = 8'h80;"),
]
for old, new in cuts:
    if text.count(old) != 1:
        raise Exception("pcp_pkg.sv: cannot cut '%s'" % old)
    text = text.replace(old, new)
output(text)
--pycode-end--
