`verilator_config
// Waivers for building the unit testbenches with Verilator (make coverage).
// The design files get none: make lint checks them with -Wall.

// the unit models and bus models mix int, longint and bus widths in their
// bookkeeping, as the top-level model does
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/*"

// the ingress testbench drives the host table port and the frontier from its
// clocked process and from its tasks, which take turns through host_busy and
// frontier_follow
lint_off -rule MULTIDRIVEN -file "*dv/unit/ingress/tb_pcp_ingress*"

// the trigger testbench waits a computed number of steps that can be zero
lint_off -rule ZERODLY -file "*dv/unit/beat/tb_pcp_trigger.sv"
