# the extra pass of the counter loop writes counts_r past its last entry, which the
# language ignores, so no register or output of the unit changes
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_ingress",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv {side}/ingress/pcp_ingress_pkg.sv "
                 "{side}/ingress/pcp_ingress_sorter.sv {side}/ingress/pcp_ingress.sv")
