# layout of one unit: synthesis, the stock flow on the router, and the
# equivalence check of the routed netlist (tools/layout.sh)
export FLOW_HOME ?= /opt/orfs/flow
LAYOUT_RUN = LAYOUT_CORES=$(LAYOUT_CORES) EQUIV_UNSET_REGISTERS=$(EQUIV_UNSET_$(2)) \
             tools/layout.sh $(1) $(2) $(3) $(4) $(5)

# The merge's queues hold data registers that no reset sets, and without this
# the check of its routed netlist found no relation between the registers in
# 49 minutes (exit 2).
EQUIV_UNSET_pcp_merge := chosen_after_reset

# DRC and LVS of a routed unit with the PDK's KLayout decks (tools/signoff.sh)
export KLAYOUT_TECH ?= $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
SIGNOFF_RUN = SIGNOFF_CORES=$(LAYOUT_CORES) tools/signoff.sh $(1) $(2) $(3)
