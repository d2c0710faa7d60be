# The copy starts the arrival of every single at ones, so a live single enters
# the compare stage with ones in its delayed openers, multiplicity and best
# opener. The rank stage writes the openers and multiplicity and the best
# stage the best opener before either is read, so those bits of each stage's
# lanes are free while the lane holds a live single. The rank stage reads the
# low bits of a token's body, so the resolve stage's bits are free only while
# its token flag is clear as well. The delay lines and the slots are black
# boxes.
import os
import sys

sys.path.insert(0, os.environ["PROOF_LIB"])
import step_equiv

LANES = 2
LANE_W = 306  # delay_lane_t
ENTRY_W = 248  # entry_t
BODY_AT = 55  # the entry's body within delay_lane_t
REWRITTEN = 82  # delayed openers, their pass bits and ids, multiplicity and best opener
BEST = 8  # best opener and its valid bit
LANE_LIVE = 1


# lane 0 of an unpacked pair sits in the upper half of the netlist's wire
def lane_bits(lane, width, first, count):
    return tuple((LANES - 1 - lane) * width + first + bit for bit in range(count))


free = []
for lane in range(LANES):
    live = [((f"u_admit.o_lanes", lane_bits(lane, LANE_W, LANE_W - 3, 3)), LANE_LIVE)]
    free.append((("u_admit.o_lanes", lane_bits(lane, LANE_W, BODY_AT, REWRITTEN)), live))
    live = [((f"u_compare.o_lanes", lane_bits(lane, LANE_W, LANE_W - 3, 3)), LANE_LIVE)]
    free.append((("u_compare.o_lanes", lane_bits(lane, LANE_W, BODY_AT, REWRITTEN)), live))
    free.append((("u_resolve.o_entries", lane_bits(lane, ENTRY_W, 0, REWRITTEN)),
                 [(("u_resolve.o_single", (lane,)), 1), (("u_resolve.o_token", (lane,)), 0)]))
    free.append((("u_rank.o_entries", lane_bits(lane, ENTRY_W, 0, BEST)),
                 [(("u_rank.o_single", (lane,)), 1)]))

step_equiv.prove(top="pcp_coinc_delay",
                 sources="{side}/pkg/pcp_pkg.sv {side}/coinc/pcp_coinc_pkg.sv {side}/coinc/pcp_coinc_fifo2.sv "
                 "{side}/coinc/pcp_coinc_delay_line.sv {side}/coinc/pcp_coinc_delay_admit.sv "
                 "{side}/coinc/pcp_coinc_delay_compare.sv {side}/coinc/pcp_coinc_delay_resolve.sv "
                 "{side}/coinc/pcp_coinc_delay_slots.sv {side}/coinc/pcp_coinc_delay_rank.sv "
                 "{side}/coinc/pcp_coinc_delay_best.sv {side}/coinc/pcp_coinc_delay.sv",
                 boxes=["pcp_coinc_delay_line", "pcp_coinc_delay_slots"],
                 free=free)
