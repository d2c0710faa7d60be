# layout of one unit: synthesis, the stock flow on the router, and the
# equivalence check of the routed netlist (tools/layout.sh)
export FLOW_HOME ?= /opt/orfs/flow
LAYOUT_RUN = LAYOUT_CORES=$(LAYOUT_CORES) tools/layout.sh $(1) $(2) $(3) $(4) $(5)
