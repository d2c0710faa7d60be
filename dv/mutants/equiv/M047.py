# the extra pass of the open-tag loop tests list_valid_r[OPEN_MAX], past the
# list, which reads as unknown, so its branch is not taken and the open tags
# that the epoch order reads do not change
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_coinc_prompt",
                 sources="{side}/pkg/pcp_pkg.sv {side}/coinc/pcp_coinc_pkg.sv {side}/coinc/pcp_coinc_fifo2.sv "
                 "{side}/coinc/pcp_coinc_prompt.sv")
