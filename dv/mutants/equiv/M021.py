# The copy resets accepted_prev_r to 3, so the accept offset and the room differ
# from reset until the first start or restart, which sets the offset and both
# word counts. Until then the writer is idle with an empty input FIFO and no
# marker pending, so the packing reads no room. The excess registers follow the
# new offset a clock after the start and the room registers two clocks after
# it, both while the writer settles and the packing reads no room either. The
# burst unit sees none of these registers, so it is a black box fed alike.
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

unstarted = [("active_r", 0), ("u_pack.u_in_fifo.count_q", 0), ("marker_phase_r", 0),
             ("restart_marker_r", 0)]
first_settle = [("settle_r", 1), ("accepted_prev_r", 0), ("marker_phase_r", 0)]
excess_guard = step_equiv.either(unstarted, first_settle)
room_guard = step_equiv.either(unstarted, [("settle_r", 1), ("marker_phase_r", 0)],
                               [("settle_r", 2), ("marker_phase_r", 0)])
step_equiv.prove(top="pcp_dma_writer",
                 sources="{side}/pkg/pcp_pkg.sv -F {side}/common.f -F {side}/dma.f",
                 free=[("accepted_prev_r", unstarted), ("accepted_prev2_r", unstarted),
                       ("accept_base_r", unstarted), ("excess_direct_r", excess_guard),
                       ("excess_wrap_r", excess_guard), ("u_room.below_r", room_guard),
                       ("u_room.direct_r", room_guard), ("u_room.wrapped_r", room_guard)],
                 boxes=["pcp_dma_burst"])
