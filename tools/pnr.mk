# layout of one unit: synthesis, the stock flow on the router, and the
# equivalence check of the routed netlist (tools/layout.sh)
export FLOW_HOME ?= /opt/orfs/flow
LAYOUT_RUN = LAYOUT_CORES=$(LAYOUT_CORES) EQUIV_REGISTERS='$(EQUIV_REGISTERS_$(2))' \
             LAYOUT_SYNTH_FLAGS="$(LAYOUT_SYNTH_$(2))" tools/layout.sh $(1) $(2) $(3) $(4) $(5)

# Without --keep-power-up gatesyn gives the merge's unreset queue registers a
# power-up value and with it folds some 8,900 register bits, most of them in
# the twelve leaves that the small build leaves empty and the nodes above
# them, into constants. eqcheck found no relation between the registers of
# that netlist within an hour, twice, also with unset_registers set to
# chosen_after_reset. With every register kept the merge has three times the
# cells, and the check passes in minutes without that key.
LAYOUT_SYNTH_pcp_merge := --keep-power-up

# eqcheck with free registers found no answer on the coincidence unit within
# an hour, twice. With every register kept in synthesis and registers paired
# by name, the job is a check of the logic between registers, and it decides.
LAYOUT_SYNTH_pcp_coinc := --keep-power-up
EQUIV_REGISTERS_pcp_coinc := paired

# DRC and LVS of a routed unit with the PDK's KLayout decks (tools/signoff.sh)
export KLAYOUT_TECH ?= $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
SIGNOFF_RUN = SIGNOFF_CORES=$(LAYOUT_CORES) tools/signoff.sh $(1) $(2) $(3)
