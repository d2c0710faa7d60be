UC := dv/unit/common

TESTS += common_fifo
common_fifo_FILES := $(UC)/common.f
common_fifo_TOP   := tb_pcp_fifo
common_fifo_SEED  := 1
common_fifo_ARGS  := -G DEPTH=5 -G WIDTH=12

TESTS += common_fifo_pow2
common_fifo_pow2_FILES    := $(UC)/common.f
common_fifo_pow2_TOP      := tb_pcp_fifo
common_fifo_pow2_SEED     := 2
common_fifo_pow2_ARGS     := -G DEPTH=8 -G WIDTH=1
common_fifo_pow2_RANDINIT := pcp_fifo

TESTS += common_fifo_depth1
common_fifo_depth1_FILES := $(UC)/common.f
common_fifo_depth1_TOP   := tb_pcp_fifo
common_fifo_depth1_SEED  := 3
common_fifo_depth1_ARGS  := -G DEPTH=1 -G WIDTH=7

TESTS += common_divider
common_divider_FILES := $(UC)/common.f
common_divider_TOP   := tb_pcp_divider
common_divider_SEED  := 1
common_divider_ARGS  := -G NUM_W=16 -G DEN_W=11

TESTS += common_divider_wide
common_divider_wide_FILES := $(UC)/common.f
common_divider_wide_TOP   := tb_pcp_divider
common_divider_wide_SEED  := 2
common_divider_wide_ARGS  := -G NUM_W=32 -G DEN_W=32 -G N_DIVS=200

TESTS += common_divider_narrow
common_divider_narrow_FILES := $(UC)/common.f
common_divider_narrow_TOP   := tb_pcp_divider
common_divider_narrow_SEED  := 3
common_divider_narrow_ARGS  := -G NUM_W=8 -G DEN_W=12

# the clock fit's slope shape, five carry-select blocks
TESTS += common_divider_slope
common_divider_slope_FILES := $(UC)/common.f
common_divider_slope_TOP   := tb_pcp_divider
common_divider_slope_SEED  := 4
common_divider_slope_ARGS  := -G NUM_W=94 -G DEN_W=50 -G N_DIVS=200

# the R-wave refinement's shape, a 9-bit quotient in steps of two clocks
TESTS += common_divider_split
common_divider_split_FILES := $(UC)/common.f
common_divider_split_TOP   := tb_pcp_divider
common_divider_split_SEED  := 6
common_divider_split_ARGS  := -G NUM_W=47 -G DEN_W=38 -G QUOTIENT_W=9 -G N_DIVS=400 -G SPLIT_STEP=1

# a short quotient in steps of one clock
TESTS += common_divider_short
common_divider_short_FILES := $(UC)/common.f
common_divider_short_TOP   := tb_pcp_divider
common_divider_short_SEED  := 7
common_divider_short_ARGS  := -G NUM_W=20 -G DEN_W=12 -G QUOTIENT_W=8 -G N_DIVS=400

TESTS += common_divider_one_bit
common_divider_one_bit_FILES := $(UC)/common.f
common_divider_one_bit_TOP   := tb_pcp_divider
common_divider_one_bit_SEED  := 5
common_divider_one_bit_ARGS  := -G NUM_W=6 -G DEN_W=1

TESTS += common_ram_1p
common_ram_1p_FILES := $(UC)/common.f
common_ram_1p_TOP   := tb_pcp_ram
common_ram_1p_SEED  := 1
common_ram_1p_ARGS  := -G PORTS=1 -G DEPTH=100 -G WIDTH=40

TESTS += common_ram_2p
common_ram_2p_FILES := $(UC)/common.f
common_ram_2p_TOP   := tb_pcp_ram
common_ram_2p_SEED  := 1
common_ram_2p_ARGS  := -G PORTS=2 -G DEPTH=64 -G WIDTH=24

# macro branch of pcp_ram_1p
TESTS += common_ram_1p_macro_2048x64
common_ram_1p_macro_2048x64_FILES := $(UC)/common_macros.f
common_ram_1p_macro_2048x64_TOP   := tb_pcp_ram
common_ram_1p_macro_2048x64_SEED  := 1
common_ram_1p_macro_2048x64_ARGS  := -D SYNTHESIS -G PORTS=1 -G DEPTH=2048 -G WIDTH=64 -G N_OPS=6000

TESTS += common_ram_1p_macro_4096x32
common_ram_1p_macro_4096x32_FILES := $(UC)/common_macros.f
common_ram_1p_macro_4096x32_TOP   := tb_pcp_ram
common_ram_1p_macro_4096x32_SEED  := 2
common_ram_1p_macro_4096x32_ARGS  := -D SYNTHESIS -G PORTS=1 -G DEPTH=4096 -G WIDTH=32

TESTS += common_ram_1p_macro_512x64
common_ram_1p_macro_512x64_FILES := $(UC)/common_macros.f
common_ram_1p_macro_512x64_TOP   := tb_pcp_ram
common_ram_1p_macro_512x64_SEED  := 3
common_ram_1p_macro_512x64_ARGS  := -D SYNTHESIS -G PORTS=1 -G DEPTH=512 -G WIDTH=64

TESTS += common_ram_1p_macro_1024x128
common_ram_1p_macro_1024x128_FILES := $(UC)/common_macros.f
common_ram_1p_macro_1024x128_TOP   := tb_pcp_ram
common_ram_1p_macro_1024x128_SEED  := 4
common_ram_1p_macro_1024x128_ARGS  := -D SYNTHESIS -G PORTS=1 -G DEPTH=1024 -G WIDTH=128

TESTS += common_sync
common_sync_FILES := $(UC)/common.f
common_sync_TOP   := tb_pcp_sync
common_sync_SEED  := 1
common_sync_ARGS  :=
