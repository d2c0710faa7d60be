[tasks]
small
prove

[options]
mode bmc
--pycode-begin--
import os
output("depth %s" % os.environ.get("FORMAL_COINC_DEPTH", "24"))
--pycode-end--
multiclock off

[engines]
abc bmc3

[script]
--pycode-begin--
import os
depth = os.environ.get("FORMAL_COINC_DEPTH", "24")
sizes = "-DCOINC_PARAMS=.SLOT_DEPTH(8),.LINE_SLOTS(8),.DELAY_CREDITS(6),.BUFFER_DEPTH(4),.QUEUE_DEPTH(8),.HOLD_DEPTH(4)"
small = sizes if "small" in tags else ""
output("read_slang --unroll-limit=10000000 -DSYNTHESIS %s -G DEPTH=%s -F coinc_formal.f --top pcp_coinc_pairing_formal" % (small, depth))
--pycode-end--
hierarchy -top pcp_coinc_pairing_formal

[files]
rtl ../../../rtl
coinc_formal.f
pcp_coinc_pairing_formal.sv
