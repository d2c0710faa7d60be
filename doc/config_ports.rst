Configuration unit and local time
=================================

``pcp_config`` is the APB4 slave of the block. It holds the shadow registers,
the two time-mark class banks indexed by epoch tag, the R-wave class pending
and active banks, the interrupt state and the host-interface registers, and it
reads the counters of the other units. ``pcp_timebase`` keeps local time.
Both are in ``rtl/config/`` with the unit's own package ``pcp_config_pkg`` and
the register read multiplexer ``pcp_config_read``.

Local time
----------

``pcp_timebase`` adds the TIME_STEP register to a 64-bit accumulator, 48 bits
of scanner time over a 16-bit fraction, at every clock after reset. Local time
is the integer part. A new TIME_STEP written at edge n is added from edge
n + 1 on.

Register access
---------------

Register transfers complete in their first access clock. A crystal-table
transfer keeps PREADY low until the sector's table pulses ``o_host_done``. A
write completes in that clock, and a read one clock later, because the table
data is registered before it reaches PRDATA. PREADY, PSLVERR and the table requests are low while
``i_rst_n`` is low and in the clock that ends at edge 0, so the first transfer
can complete at edge 1.

The following behaviour is not fixed by the register tables and is defined
here:

* Bits outside a register's fields are ignored on a write and read as zero.
  This applies to ENERGY_WINDOW, CAL_CTRL, IRQ_STATUS, IRQ_ENABLE,
  LATE_COMMIT, DMA_CTRL and the FOV_MASK rows, whose bits below the diagonal
  are also dropped.
* WINDOW, DELAY, POLICY, STALE_TIMEOUT, BEAT_SOURCE, BAND_MODE and
  GATE_COUNT are checked on all 32 bits. BAND_PERCENT is checked on its two
  fields, and bits [31:16] are ignored. The coarse fields drop bits [31:24]
  first, so RR_NOMINAL is checked on bits [23:0].
* GATE_COUNT is legal from 1 to MAX_GATES. ENERGY_LOW above ENERGY_HIGH and
  a GATE_DELAY below DETECT_LATENCY are accepted.
* COMMIT ignores bits [31:2]. A write of 0 is accepted and does nothing.
* A sector counter with c = 7 is unmapped. The gate window spans every 6-bit
  gate code, 0xA00 to 0xDFF, and gates from MAX_GATES up read as zero.

Commits
-------

A time-mark request copies the shadow registers into the bank of the new tag
and sets COMMIT_STATUS bit 0 at once. The unit then searches for T, starting
at the first mark at or after L(n) and stepping one mark per clock, and raises
``o_tm_pending`` with ``o_tm_commit_time`` once T is found. This takes 19
clocks at most (COMMIT_GUARD of 2^32 - 1 with L(n) on a mark). The guard is
sampled at the request. COMMIT_TIME reads the previous T until the search
ends. ``i_tm_retire`` flips ``o_tm_cur_tag`` and ends the commit.

An R-wave request copies the shadow registers into the pending bank and raises
``o_r_pending_valid``. ``i_r_applied`` copies the pending bank into the active
one and clears it.

Ports
-----

.. table:: pcp_config ports (parameters N_SECTORS, N_CRYSTALS, MAX_GATES)

   ===================== ===== ======================================= =====================================================
   Port                  Dir   Type                                    Description
   ===================== ===== ======================================= =====================================================
   i_clk, i_rst_n        in
   i_apb_*               in    as at the top level                     PSEL, PENABLE, PWRITE, PADDR, PWDATA, PSTRB, PPROT
   o_apb_*               out   as at the top level                     PRDATA, PREADY, PSLVERR
   o_irq                 out   logic                                   Registered ``|(IRQ_STATUS & IRQ_ENABLE)``
   i_local_time          in    time_t                                  From ``pcp_timebase``
   o_time_step           out   logic [31:0]                            TIME_STEP, to ``pcp_timebase``
   o_commit_guard        out   logic [31:0]                            COMMIT_GUARD
   o_tm_settings         out   tm_settings_t [2]                       Time-mark class banks, indexed by tag
   o_tm_cur_tag          out   logic                                   Tag of the current epoch
   o_tm_pending          out   logic                                   T is known and the commit waits for its mark
   o_tm_commit_time      out   time_t                                  T, valid with ``o_tm_pending``
   i_tm_retire           in    logic                                   Pulse from the coincidence unit
   i_late_commit         in    logic [N_SECTORS-1:0]                   Pulses from the ingress units
   o_r_active            out   r_settings_t                            Active R-wave class settings
   o_r_pending           out   r_settings_t                            Pending R-wave class settings
   o_r_pending_valid     out   logic                                   An R-wave commit waits for a beat boundary
   i_r_applied           in    logic                                   Pulse from the beat classifier
   o_table_valid         out   logic [N_SECTORS-1:0]                   Host access of one sector's table, held until done
   o_table_write         out   logic
   o_table_addr          out   logic [LOCAL_ID_W-1:0]                  Local crystal
   o_table_bank          out   logic                                   Shadow bank, the inverse of the active BANK
   o_table_wdata         out   cal_t
   i_table_done          in    logic [N_SECTORS-1:0]                   One-clock pulse per sector
   i_table_rdata         in    cal_t [N_SECTORS]                       Valid with the sector's done
   o_dma_enable          out   logic                                   DMA_CTRL.ENABLE
   o_dma_restart         out   logic                                   One-clock pulse the clock after a RESTART write
   o_ring_base           out   logic [63:0]                            RING_BASE_HI, RING_BASE_LO
   o_ring_size           out   logic [31:0]
   o_rd_ptr              out   logic [31:0]
   o_watermark           out   logic [31:0]
   o_flush_timeout       out   logic [31:0]
   o_spi_div             out   logic [31:0]                            SPI_DIV, unused in this release
   i_wr_ptr              in    logic [31:0]                            WR_PTR
   i_fill                in    logic [31:0]                            FILL
   i_dma_error           in    logic                                   DMA_STATUS.ERROR
   i_dma_error_event     in    logic                                   Sets the DMA_ERROR interrupt
   i_dma_idle            in    logic                                   DMA_STATUS.IDLE
   i_watermark_hit       in    logic                                   Sets the WATERMARK interrupt while high
   i_sector_counts       in    logic [N_SECTORS-1:0][6:0][31:0]        Ingress counters, register order
   i_coinc_counts        in    logic [4:0][31:0]                       Coincidence unit counters
   i_beat_counts         in    logic [9:0][31:0]                       Gate tagger beat counters
   i_fmt_counts          in    logic [1:0][31:0]                       Formatted prompts and delayeds
   i_dma_counts          in    logic [3:0][31:0]                       DMA drops and words acknowledged
   i_gate_counts         in    logic [MAX_GATES-1:0][3:0][31:0]        Gate tagger gate counters
   i_epoch               in    logic [31:0]                            Formatter's epoch number, read at EPOCH
   ===================== ===== ======================================= =====================================================

.. table:: pcp_timebase ports

   ===================== ===== ======================================= =====================================================
   Port                  Dir   Type                                    Description
   ===================== ===== ======================================= =====================================================
   i_clk, i_rst_n        in
   i_time_step           in    logic [31:0]                            Scanner LSBs per clock, 16.16
   o_local_time          out   time_t                                  L(n) in the clock that ends at edge n
   ===================== ===== ======================================= =====================================================
