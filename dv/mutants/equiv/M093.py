# the horizon takes a lane only while no lane is waiting, when neither lane
# moves, so move[1] names the same lane as move[0] and the admission is unchanged
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_coinc_delay_admit",
                 sources="{side}/pkg/pcp_pkg.sv {side}/coinc/pcp_coinc_pkg.sv "
                 "{side}/coinc/pcp_coinc_delay_admit.sv")
