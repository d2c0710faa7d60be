beat/pcp_beat_pkg.sv
beat/pcp_trigger.sv
beat/pcp_beat_arrival.sv
beat/pcp_beat_history.sv
beat/pcp_beat_band.sv
beat/pcp_beat_mark_search.sv
beat/pcp_beat_classifier.sv
beat/pcp_gate_counts.sv
beat/pcp_gate_tagger.sv
output/pcp_listmode_fmt.sv
