# The copy resets s0_r to ones. The pipeline's data registers move with their
# valid bits, so the ones travel down the stages as an empty pair of lanes and
# leave at o_items while o_valid is clear. Each stage's data register is free while
# both of its lanes are empty. The counter events take their delayed and accepted
# bits from stage 4 whatever its valid bits, so those bits of gate_events_r are
# free while no gate is hit, when the gate counts do not read them.
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv


# both lanes of a stage empty (valid_r holds two bits a stage, from stage 1)
def empty(stage):
    return (("valid_r", range(2 * (stage - 1), 2 * stage)), 0)


# bits 0 and 1 of each lane's event are its accepted and delayed bits, the rest its hits
event_flags = (0, 1, 66, 67)
no_hits = (("gate_events_r", tuple(bit for bit in range(132) if bit not in event_flags)), 0)
step_equiv.prove(top="pcp_gate_tagger",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/common.f -F {side}/beat.f",
                 free=[("s0_r", [("s0_valid_r", 0)])] +
                 [(f"s{stage}_r", [empty(stage)]) for stage in range(1, 6)] +
                 [(("gate_events_r", event_flags), [no_hits])],
                 outputs=[("o_items", [empty(5)])],
                 cases=["s2_r", ("gate_events_r", event_flags)])
