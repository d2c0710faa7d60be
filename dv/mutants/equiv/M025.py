# every one of the IRQ_BITS bits of irq_events is assigned after its default, so
# the default reaches no register or output
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_config",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/config.f")
