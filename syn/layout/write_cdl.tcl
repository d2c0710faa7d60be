# netlist of the routed unit for LVS
# Fill and decap cells are written too, because the layout holds the decaps'
# transistors and LVS would count them as extra devices.
read_db $::env(LAYOUT_DB)
write_cdl -include_fillers -masters $::env(CDL_MASTERS) $::env(CDL_OUT)
