# Release checks of the synthesized netlist, run by make netlist-smoke and make
# netlist-reset, outside make ci. Each run reads the prepared netlist from
# NETLIST_DIR, which the make target sets. GATE_SIM_ARGS adds the cell models.
NETLIST_TESTS := netlist_smoke netlist_reset
NETLIST_PARAMS := $(addprefix -G,$(PARAMS_$(NETLIST_BUILD)))

netlist_smoke_FILES := dv/netlist/tb_top_netlist.f
netlist_smoke_TOP := tb_top
netlist_smoke_SEED := 1
netlist_smoke_ARGS := +test=top_smoke $(NETLIST_PARAMS) +max_cycles=200000 $(GATE_SIM_ARGS)
netlist_smoke_TIMEOUT := 3600

netlist_reset_FILES := dv/netlist/tb_reset_known.f
netlist_reset_TOP := tb_reset_known
netlist_reset_SEED := 1
netlist_reset_ARGS := $(NETLIST_PARAMS) $(GATE_SIM_ARGS)
netlist_reset_TIMEOUT := 1800
