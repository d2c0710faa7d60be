// rtl/common.f: the common wrappers. Paths are relative to this file:
// read it with -F (never -f), e.g. from rtl/pcp.f as "-F common.f", so that a
// copy of rtl/ (RTL_DIR, used by the mutant runner) reads its own copies.
// The SRAM macro simulation models are not listed here: see rtl/macros/macros.f.
common/pcp_sync.sv
common/pcp_fifo.sv
common/pcp_ram_1p.sv
common/pcp_ram_2p.sv
common/pcp_divider.sv
