# The copy resets prev_r to ones. prev_r is read only for an item keyed before
# the start of the current region, and cur_r stays at its reset value of zero,
# with no start, until the first beat record writes prev_r from cur_r. The gate
# counts see neither register, so they are a black box fed alike.
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_gate_tagger",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/common.f -F {side}/beat.f",
                 register="prev_r",
                 guard=[("cur_r", 0)],
                 boxes=["pcp_gate_counts"])
