# The copy resets work_close_r to one. The register is read only in STATE_FINISH,
# which is reached only through STATE_CLASSIFY, where it is written, and
# STATE_START, so it may differ in every other state (STATE_START is 3 and
# STATE_FINISH 4). The arrival, history, band and mark search units never see it
# except through the history's push in STATE_FINISH, so they are black boxes fed
# alike.
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

step_equiv.prove(top="pcp_beat_classifier",
                 sources="{side}/pkg/pcp_pkg.sv {side}/pkg/pcp_reg_pkg.sv -F {side}/common.f -F {side}/beat.f",
                 register="work_close_r",
                 guard=[("state_r", tuple(state for state in range(16) if state not in (3, 4)))],
                 boxes=["pcp_beat_arrival", "pcp_beat_history", "pcp_beat_band", "pcp_beat_mark_search"])
