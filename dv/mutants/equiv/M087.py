# the extra pass of the loop writes loaded_r past its last tag, which the
# language ignores, so no register or output of the compare stage changes
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_coinc_delay_compare",
                 sources="{side}/pkg/pcp_pkg.sv {side}/coinc/pcp_coinc_pkg.sv "
                 "{side}/coinc/pcp_coinc_delay_compare.sv")
