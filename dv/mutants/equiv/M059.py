# the period register is read by the candidate's span while a band record waits for its
# decision and by the refinement at a declaration; every band record writes it, and
# band_pending_r, decide_r and declare_r all stay clear until the first one
# The correlator, the metric and the dividers never see the period, so they are black
# boxes fed alike, which keeps their many array writes out of the proof.
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_rwave_detector",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/macros/macros.f "
                 "-F {side}/common.f -F {side}/rwave.f",
                 register="period_r",
                 guard=[("band_pending_r", 0), ("decide_r", 0), ("declare_r", 0)],
                 boxes=["pcp_ram_1p", "pcp_rwave_ncc", "pcp_rwave_metric", "pcp_divider"])
