# simulation
# poppy exits 1 both on a compile error and on a failed check, so run_test.sh reads the
# first line of the --status file ("refused" when the design did not build)
SIM          := poppy sim
# one simulation thread a run, because make ci gives each run one job slot of a
# slot per core; tools/README.rst has the processor times measured both ways.
# The compilation is held to one thread as well, which cut the processor time of
# the short top-level runs by half on a loaded machine.
SIM_FLAGS    := --timescale 1ns/1ps --threads 1 --build-threads 1
SIM_STATUS    = --status $(1) --status-ended
SIM_RANDINIT  = --two-state=random:$(1) --two-state-module $(2)

# testbenches under Verilator, with assertions and timing
# The C++ is built without optimization. In make test-verilator the 4-sector
# testbench took 14.4 processor minutes to build at -O0 and 33.9 at -O1, and
# top_random ran in 4.8 and 1.0 minutes, so -O1 would pay off only after more
# than five runs of top_random on one build. That build serves top_smoke,
# top_random and top_registers, 5.7 minutes in all at -O0. The default -Os took
# over 20 minutes to compile.
# The R-wave unit testbench is the exception: with coverage, its build took 0.8
# processor minutes at -O0 and 1.0 at -O1, and rwave_refractory ran in 0.3 at
# -O1 but had not ended after 2.0 at -O0, so the Makefile builds it at -O1.
# -MAKEFLAGS replaces the flags that verilator gives the C++ make, its -j among
# them, so the job count is passed again here.
# Every build compiles Verilator's own runtime with the same flags, about 21
# processor seconds at -O0, so the C++ goes through ccache, with one cache for
# the builds under build/. Without ccache the builds run as before.
# CCACHE_DEPEND takes a miss's headers from the -MMD list rather than running
# the preprocessor again (7.8 s on the largest file of tb_top), so a changed
# system header needs make clean.
VL_OPT ?= -O0
VL_OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR := $(BUILD)/verilator/ccache
export CCACHE_DEPEND := 1
VERILATOR_BUILD = verilator --binary --timing --assert --timescale 1ns/1ps --quiet-exit \
                  -MAKEFLAGS "-j $(VL_JOBS) OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=$(VL_OPT) OBJCACHE=$(VL_OBJCACHE)"

# lint
VERILATOR_LINT := verilator --lint-only -Wall --quiet
SLANG_LINT     := slang -q -Werror

# elaboration checks
# gatesyn defines SYNTHESIS itself, so pcp_ram_1p takes its macro branch and the macros
# stay black boxes
SRAM_MACROS := RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
               RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist
# clock gate module, if the design gets one
CLOCK_GATE_MODULE ?=
ELAB_BLACKBOXES := $(SRAM_MACROS) $(CLOCK_GATE_MODULE)
ELAB := gatesyn lint --rules chip --no-latches --portable \
        $(addprefix --blackbox ,$(ELAB_BLACKBOXES))
# written only when the checks pass
ELAB_REPORT = --elab $(1)

# format
FORMAT       := verible-verilog-format
FORMAT_CHECK := verible-verilog-format --verify --inplace

# implementation
SYNTH := gatesyn
PNR   := laypnr
EQUIV := eqcheck

# synthesis and timing at the slow corner
# the first Liberty file sets the units, so the standard cells come before the macros
PDK_ROOT ?= /opt/pdk
SYNTH_PDK := $(PDK_ROOT)/ihp-sg13g2/libs.ref
export SYNTH_LIBS := $(SYNTH_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
                     $(foreach m,$(SRAM_MACROS),$(SYNTH_PDK)/sg13g2_sram/lib/$(m)_slow_1p08V_125C.lib)
export SYNTH_LEFS := $(SYNTH_PDK)/sg13g2_stdcell/lef/sg13g2_tech.lef \
                     $(SYNTH_PDK)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
                     $(foreach m,$(SRAM_MACROS),$(SYNTH_PDK)/sg13g2_sram/lef/$(m).lef)
export SYNTH_BLACKBOXES := $(SRAM_MACROS)
# the cells that the layout flow's platform bars
export SYNTH_DONT_USE := sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
# at most 4 threads, so that synthesis leaves room on a shared machine
export SYNTH_THREADS := $(if $(filter 1 2 3,$(NPROC)),$(NPROC),4)
SYNTH_RUN = tools/synth.sh $(1) $(2) $(3) $(4) $(5)

# simulation of netlists, with the PDK's cell models and their specify blocks
# left out, which drops the timing checks; every register starts unknown
GATE_CELL_DIR := $(SYNTH_PDK)/sg13g2_stdcell/verilog
GATE_SIM_ARGS := -nospecify $(GATE_CELL_DIR)/sg13g2_udp.v $(GATE_CELL_DIR)/sg13g2_stdcell.v

include tools/pnr.mk
