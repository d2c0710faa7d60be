config/pcp_config_pkg.sv
config/pcp_timebase.sv
config/pcp_config_read.sv
config/pcp_config.sv
