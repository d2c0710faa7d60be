# The copy sets last_valid_r in reset, so last_valid_r differs for the clock after
# reset and last_bound_valid_r for the clock after that. The bound is read only
# for a record at the head of the decision's queue. Reset empties the queue and
# the enumeration's output stage, so no record reaches the queue before the
# second clock, and the queue is still empty while last_bound_valid_r differs.
# The stages around the enumeration and the decision never see either register,
# so they are black boxes fed alike.
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

empty_queue = ("u_decide.u_queue.count_r", 0)
step_equiv.prove(top="pcp_coinc",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/common.f -F {side}/coinc.f",
                 free=[("u_decide.last_valid_r", [empty_queue, ("u_enum.read_valid_r", 0)]),
                       ("u_decide.last_bound_valid_r", [empty_queue])],
                 boxes=["pcp_coinc_prompt", "pcp_coinc_ring", "pcp_coinc_delay", "pcp_coinc_order"])
