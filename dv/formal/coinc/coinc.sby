[tasks]
prove
small

[options]
mode bmc
depth 25
multiclock off

[engines]
smtbmc yices

[script]
prove: read_slang --unroll-limit=10000000 -DSYNTHESIS -F coinc_formal.f --top pcp_coinc_pairing_formal
small: read_slang --unroll-limit=10000000 -DSYNTHESIS -DCOINC_PARAMS=.SLOT_DEPTH(8),.LINE_SLOTS(10),.DELAY_CREDITS(8),.BUFFER_DEPTH(8),.QUEUE_DEPTH(8),.HOLD_DEPTH(4) -F coinc_formal.f --top pcp_coinc_pairing_formal
prep -top pcp_coinc_pairing_formal

[files]
rtl ../../../rtl
coinc_formal.f
pcp_coinc_pairing_formal.sv
