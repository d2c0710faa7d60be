# tools/tools.mk: every command line of the team's tools, in one place.
# Included by the top-level Makefile; nothing else names a tool.
#   poppy   - simulation (SIM)
#   gatesyn - synthesis front end: the elab check (ELAB), later synthesis
#   laypnr  - place and route (later)
#   eqcheck - equivalence (later)
# Open tools: Verilator and slang (lint), Verible (format), Yosys/SymbiYosys (formal, later).

# ---------------------------------------------------------------------------
# Simulation: poppy compiles and runs in one step.
#   $(SIM) <sources/-F lists> --top TOP --seed N [+plusargs] [-G P=V] [-D M]
# Exit 1 on a compile error AND on $error/$fatal/a failed assertion; the
# --status file tells them apart: its first line is "refused" when the design
# did not build, "ran N" (N errors) or "stopped" (-timeout) when it ran.
# Random start state of a module: --two-state=random:SEED --two-state-module M.
# ---------------------------------------------------------------------------
SIM          := poppy sim
SIM_FLAGS    := --timescale 1ns/1ps
SIM_STATUS    = --status $(1) --status-ended
SIM_RANDINIT  = --two-state=random:$(1) --two-state-module $(2)

# ---------------------------------------------------------------------------
# Lint: Verilator -Wall (with the waiver file) and slang, both exit non-zero on
# any warning left.
# ---------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall --quiet
SLANG_LINT     := slang -q -Werror

# ---------------------------------------------------------------------------
# Elab: gatesyn's front end under the chip rules. SYNTHESIS is defined by
# gatesyn itself, so pcp_ram_1p takes its macro branch: the SRAM macros are
# declared by their models (rtl/macros/macros.f) and kept as black boxes.
# Refuses latches (and clock gates, loops of logic), combinational loops,
# undriven and multiply driven nets. Exit 0 only when clean.
# ---------------------------------------------------------------------------
SRAM_MACROS := RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
               RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist
# The design's clock gate module, if it gets one (kept as a black box).
CLOCK_GATE_MODULE ?=
ELAB_BLACKBOXES := $(SRAM_MACROS) $(CLOCK_GATE_MODULE)
ELAB := gatesyn lint --rules chip --no-latches --portable \
        $(addprefix --blackbox ,$(ELAB_BLACKBOXES))
# Report: the elaborated design (written only when the checks pass).
ELAB_REPORT = --elab $(1)

# ---------------------------------------------------------------------------
# Format (Verible): house style.
# ---------------------------------------------------------------------------
FORMAT       := verible-verilog-format
FORMAT_CHECK := verible-verilog-format --verify --inplace

# ---------------------------------------------------------------------------
# Later: synthesis, place and route, equivalence.
#   SYNTH  := gatesyn --top pcp_top --lib ... --lef ... --same-polarity --threads $(NPROC)
#   PNR    := laypnr
#   EQUIV  := eqcheck --config
# ---------------------------------------------------------------------------
SYNTH := gatesyn
PNR   := laypnr
EQUIV := eqcheck
