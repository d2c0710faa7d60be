import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_coinc_window",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/coinc.f")
