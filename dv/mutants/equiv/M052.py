# the slope's -Su is written together with slope_full_r and read only in S_DONE,
# which the slope stage reaches only after slope_full_r was set
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_ecg_clockfit",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/macros/macros.f "
                 "-F {side}/common.f -F {side}/ecg.f",
                 register="u_moments.slope_neg_u_r",
                 guard=[("u_moments.slope_full_r", 0), ("u_slope.slope_state_r", 0)],
                 boxes=["pcp_ram_1p"])
