`verilator_config
// Waivers for building the top-level testbench with Verilator (make
// test-verilator). The design files get none: make lint checks them with -Wall.

// the bench and the model mix int, longint and bus widths in their bookkeeping,
// and the simulator used by make test reads them the same way
lint_off -rule WIDTHEXPAND -file "*/pcp_model_pkg.sv"
lint_off -rule WIDTHTRUNC -file "*/pcp_model_pkg.sv"
lint_off -rule WIDTHEXPAND -file "*/tb_*.sv*"
lint_off -rule WIDTHTRUNC -file "*/tb_*.sv*"
lint_off -rule WIDTHEXPAND -file "*/pcp_tb_clk.sv"
