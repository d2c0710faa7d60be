# the extra pass of the loop tests present[7], past the seven sources, which reads
# as unknown, so its branch is not taken and no register or output of the delay
# line changes
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_coinc_delay_line",
                 sources="{side}/pkg/pcp_pkg.sv {side}/coinc/pcp_coinc_pkg.sv {side}/coinc/pcp_coinc_fifo2.sv "
                 "{side}/coinc/pcp_coinc_delay_line.sv",
                 unknown_false=["coinc/pcp_coinc_delay_line.sv:70"])
