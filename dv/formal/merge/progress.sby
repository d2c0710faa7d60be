[tasks]
progress
stale
invariant
order

[options]
progress: mode bmc
progress: depth 17
stale: mode bmc
stale: depth 9
invariant: mode prove
invariant: depth 3
order: mode bmc
order: depth 2
multiclock off

[engines]
progress: abc bmc3
stale: abc bmc3
invariant: smtbmc yices
order: abc bmc3 -c

[script]
progress: read_slang -D SYNTHESIS -D START_FREE pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
stale: read_slang -D SYNTHESIS -D START_FREE -D PART_STALE pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
invariant: read_slang -D SYNTHESIS pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
order: read_slang -D SYNTHESIS -D ORDER_LEMMAS -D ORDER_STEP pcp_pkg.sv pcp_merge_pkg.sv pcp_merge_queue.sv pcp_merge_leaf.sv pcp_merge_node.sv pcp_merge_markers.sv pcp_merge.sv pcp_merge_env.sv pcp_merge_progress_formal.sv --top pcp_merge_progress_formal
prep -top pcp_merge_progress_formal
invariant: chformal -remove */a_sorted */a_heap */a_frontier */a_stale
order: chformal -remove */a_ahead */a_cand */a_deep */a_frontier */a_future_bound */a_heap */a_held_bound */a_out */a_stale */a_taken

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
