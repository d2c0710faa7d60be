`verilator_config
// Lint waivers for pcp_top (make lint). Every waiver line is preceded by a
// comment giving the reason. Keep them narrow: name the file and the lines.
// (A comment may not start with the tool's name: it would be read as a directive.)
//
// Example:
// // pcp_foo.sv: bit 0 of the address is unused because words are 2-aligned.
// lint_off -rule UNUSEDSIGNAL -file "*/pcp_foo.sv" -match "*'addr'[0]*"

// the packages hold the register map and word layouts for every unit and for
// software, so each build leaves some of their constants unread
lint_off -rule UNUSEDPARAM -file "*/pkg/pcp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pkg/pcp_reg_pkg.sv"

// the r-wave packages hold constants of both r-wave units, so each unit leaves some unread
lint_off -rule UNUSEDPARAM -file "*/rwave/pcp_rwave_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rwave/pcp_rwave_coef_pkg.sv"
