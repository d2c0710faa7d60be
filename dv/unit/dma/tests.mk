# Unit tests of the DMA writer (rtl/output/pcp_dma_writer.sv). One testbench,
# the scenario chosen with +test=NAME.
UD := dv/unit/dma

TESTS += dma_ring_contents
dma_ring_contents_FILES := $(UD)/dma.f
dma_ring_contents_TOP := tb_pcp_dma_writer
dma_ring_contents_SEED := 1
dma_ring_contents_ARGS := +test=ring_contents
dma_ring_contents_RANDINIT :=

TESTS += dma_ring_contents_alternate
dma_ring_contents_alternate_FILES := $(UD)/dma.f
dma_ring_contents_alternate_TOP := tb_pcp_dma_writer
dma_ring_contents_alternate_SEED := 2
dma_ring_contents_alternate_ARGS := +test=ring_contents_alternate
dma_ring_contents_alternate_RANDINIT :=

TESTS += dma_random_init
dma_random_init_FILES := $(UD)/dma.f
dma_random_init_TOP := tb_pcp_dma_writer
dma_random_init_SEED := 3
dma_random_init_ARGS := +test=ring_contents
dma_random_init_RANDINIT := pcp_dma_writer

TESTS += dma_flush_realign
dma_flush_realign_FILES := $(UD)/dma.f
dma_flush_realign_TOP := tb_pcp_dma_writer
dma_flush_realign_SEED := 1
dma_flush_realign_ARGS := +test=flush_realign
dma_flush_realign_RANDINIT :=

TESTS += dma_ring_full
dma_ring_full_FILES := $(UD)/dma.f
dma_ring_full_TOP := tb_pcp_dma_writer
dma_ring_full_SEED := 1
dma_ring_full_ARGS := +test=ring_full
dma_ring_full_RANDINIT :=

TESTS += dma_error_outstanding
dma_error_outstanding_FILES := $(UD)/dma.f
dma_error_outstanding_TOP := tb_pcp_dma_writer
dma_error_outstanding_SEED := 1
dma_error_outstanding_ARGS := +test=error_outstanding
dma_error_outstanding_RANDINIT :=

TESTS += dma_full_rate
dma_full_rate_FILES := $(UD)/dma.f
dma_full_rate_TOP := tb_pcp_dma_writer
dma_full_rate_SEED := 1
dma_full_rate_ARGS := +test=full_rate
dma_full_rate_RANDINIT :=

TESTS += dma_half_ready_rate
dma_half_ready_rate_FILES := $(UD)/dma.f
dma_half_ready_rate_TOP := tb_pcp_dma_writer
dma_half_ready_rate_SEED := 1
dma_half_ready_rate_ARGS := +test=half_ready_rate
dma_half_ready_rate_RANDINIT :=

TESTS += dma_watermark
dma_watermark_FILES := $(UD)/dma.f
dma_watermark_TOP := tb_pcp_dma_writer
dma_watermark_SEED := 1
dma_watermark_ARGS := +test=watermark
dma_watermark_RANDINIT :=

TESTS += dma_enable_disable
dma_enable_disable_FILES := $(UD)/dma.f
dma_enable_disable_TOP := tb_pcp_dma_writer
dma_enable_disable_SEED := 1
dma_enable_disable_ARGS := +test=enable_disable
dma_enable_disable_RANDINIT :=

TESTS += dma_reset_midtraffic
dma_reset_midtraffic_FILES := $(UD)/dma.f
dma_reset_midtraffic_TOP := tb_pcp_dma_writer
dma_reset_midtraffic_SEED := 1
dma_reset_midtraffic_ARGS := +test=reset
dma_reset_midtraffic_RANDINIT :=

TESTS += dma_ring_large
dma_ring_large_FILES := $(UD)/dma.f
dma_ring_large_TOP := tb_pcp_dma_writer
dma_ring_large_SEED := 3
dma_ring_large_ARGS := +test=ring_large
dma_ring_large_RANDINIT :=

TESTS += dma_reset_short
dma_reset_short_FILES := $(UD)/dma.f
dma_reset_short_TOP := tb_pcp_dma_writer
dma_reset_short_SEED := 1
dma_reset_short_ARGS := +test=reset_short
dma_reset_short_RANDINIT :=

TESTS += dma_fill_undefined
dma_fill_undefined_FILES := $(UD)/dma.f
dma_fill_undefined_TOP := tb_pcp_dma_writer
dma_fill_undefined_SEED := 1
dma_fill_undefined_ARGS := +test=fill_undefined
dma_fill_undefined_RANDINIT :=

TESTS += dma_marker_lost
dma_marker_lost_FILES := $(UD)/dma.f
dma_marker_lost_TOP := tb_pcp_dma_writer
dma_marker_lost_SEED := 1
dma_marker_lost_ARGS := +test=marker_lost
dma_marker_lost_RANDINIT :=

TESTS += dma_marker_split
dma_marker_split_FILES := $(UD)/dma.f
dma_marker_split_TOP := tb_pcp_dma_writer
dma_marker_split_SEED := 1
dma_marker_split_ARGS := +test=marker_split
dma_marker_split_RANDINIT :=
