Pisolite-CP microarchitecture
==============================

The block is a chain of units joined by a two-lane item stream, with one
configuration unit beside it. Types and widths are in ``pcp_pkg`` and the
register map in ``pcp_reg_pkg``. The rules that the ports must show are in
the interface specification; this document fixes how the units divide them.

.. code-block:: text

   sector links ─► pcp_ingress x N ─► pcp_merge ─► pcp_coinc ─► pcp_gate_tagger ─► pcp_listmode_fmt ─► pcp_dma_writer ─► AXI4
                    │  pcp_crystal_table x N             ▲                  ▲
                    │                                    │                  │
   APB ─► pcp_config (shadow, pending, active, counters) │   i_rtrig ─► pcp_trigger ─► pcp_beat_classifier
                    pcp_timebase (local time)

Item stream
-----------

Between merge, coincidence unit, gate tagger and formatter the stream is two
lanes of ``item_t`` (an unpacked array ``item_t items [LANES]``) with
``valid[1:0]`` and one ``ready``. Lane 0 is earlier
in stream order than lane 1, and lane 1 is valid only when lane 0 is valid.
When ``ready`` is high every valid lane is taken. ``ready`` may depend on
``valid`` only through registered state, never combinationally, so every
output is registered or comes from a FIFO.

.. table:: Fields of ``item_t`` by kind

   ============== ============================================================================
   Kind           Fields used
   ============== ============================================================================
   SINGLE         stamp (corrected time), crystal_a (global ID), sector, energy, tag
   PROMPT         stamp (key), crystal_a, crystal_b, tof, tag (opener's epoch tag);
   DELAYED        after the tagger also gate and beat
   TIME_MARK      stamp (T), flag (commit)
   STALE          stamp (frontier), sector
   RECOVER        stamp (rejoin time), sector
   LOSS           stamp (key of the time mark it follows), code (cause), sector, value (count)
   RWAVE          stamp (t_R), beat (new beat number), flag (late)
   VERDICT        beat (closed beat number), code[1:0] (verdict), value[23:0] (RR)
   EPOCH          code[1:0] (class)
   ============== ============================================================================

Unused fields are zero. The formatter numbers epochs and fills the counts.

Ingress to merge
----------------

Each ``pcp_ingress`` instance offers ``single_t`` singles with valid and ready,
and always drives its horizon (``o_horizon``) and stale state (``o_stale``).
A single is offered only when it is at or before ``o_horizon`` or the sector is
stale, so the merge may release it against the other sectors. The merge sends
back its frontier (``i_frontier``), which the ingress uses when it rejoins.
``o_rejoin`` pulses for one clock at a rejoin, with ``o_horizon`` holding the
rejoin time in that clock.

Each ingress keeps per-cause loss deltas. The merge pulses ``o_report`` when it
emits a time mark; every ingress then moves its deltas into
``o_loss_report`` and clears them in the same clock, so an increment in that
clock lands in the next report. The merge walks the reports one cause per
clock after the time mark.

.. table:: pcp_ingress ports (parameters SECTOR, N_CRYSTALS, SORTER_DEPTH)

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_tvalid              in    logic
   o_tready              out   logic
   i_tdata               in    beat_t
   i_local_time          in    time_t
   i_tm_settings         in    tm_settings_t [2]               Indexed by epoch tag
   i_tm_cur_tag          in    logic                           Tag of the current epoch
   i_tm_pending          in    logic
   i_tm_commit_time      in    time_t                          T while pending
   o_late_commit         out   logic                           Pulse at the request if late
   o_table_read          out   logic                           Datapath table read
   o_table_addr          out   logic [LOCAL_ID_W-1:0]
   i_table_data          in    cal_t [2]                       Both banks, one clock after the read
   i_table_hold          in    logic                           No read this clock
   o_single              out   single_t
   o_single_valid        out   logic
   i_single_ready        in    logic
   o_horizon             out   time_t
   o_stale               out   logic
   o_rejoin              out   logic
   i_frontier            in    time_t
   i_report              in    logic
   o_loss_report         out   logic [3:0][31:0]               INVALID, RANGE, LATE, STALE_LATE
   o_counts              out   logic [6:0][31:0]               Register counters, sector order
   ===================== ===== =============================== ==================================

.. table:: pcp_crystal_table ports (parameter N_CRYSTALS)

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_read                in    logic
   i_read_addr           in    logic [LOCAL_ID_W-1:0]
   o_read_data           out   cal_t [2]                       One clock after i_read
   o_hold                out   logic                           Asks the ingress for a free clock
   i_host_valid          in    logic                           Held until o_host_done
   i_host_write          in    logic
   i_host_addr           in    logic [LOCAL_ID_W-1:0]
   i_host_bank           in    logic
   i_host_wdata          in    cal_t
   o_host_done           out   logic                           One-clock pulse
   o_host_rdata          out   cal_t                           Valid with o_host_done
   ===================== ===== =============================== ==================================

The table is one ``pcp_ram_1p`` of N_CRYSTALS x 64 bits, bank 0 in bits
[23:0] and bank 1 in bits [47:24], written with a bit mask.

Merge
-----

.. table:: pcp_merge ports (parameter N_SECTORS)

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_single              in    single_t [N_SECTORS]
   i_single_valid        in    logic [N_SECTORS]
   o_single_ready        out   logic [N_SECTORS]
   i_horizon             in    time_t [N_SECTORS]
   i_stale               in    logic [N_SECTORS]
   i_rejoin              in    logic [N_SECTORS]
   o_frontier            out   time_t                          To the ingress units
   i_local_time          in    time_t
   i_tm_pending          in    logic
   i_tm_commit_time      in    time_t
   o_report              out   logic
   i_loss_report         in    logic [N_SECTORS][3:0][31:0]
   o_items               out   item_t [LANES]
   o_valid               out   logic [1:0]
   i_ready               in    logic
   o_horizon             out   time_t                          See below
   ===================== ===== =============================== ==================================

``o_horizon`` promises that every single transferred on ``o_items`` from this
clock on is strictly after it. The coincidence unit closes windows with it.

Coincidence unit
----------------

.. table:: pcp_coinc ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_items               in    item_t [LANES]
   i_valid               in    logic [1:0]
   o_ready               out   logic
   i_horizon             in    time_t
   i_tm_settings         in    tm_settings_t [2]
   i_tm_cur_tag          in    logic
   i_tm_pending          in    logic
   o_items               out   item_t [LANES]
   o_valid               out   logic [1:0]
   i_ready               in    logic
   o_epoch_retire        out   logic                           Pulse when the flagged mark leaves
   o_counts              out   logic [4:0][31:0]               Register counters
   ===================== ===== =============================== ==================================

The unit is a pipeline of one-clock stages that takes two items a clock and
gives two items a clock. Every single that is not dropped as WINDOW_FULL gets
a sequence number, whose low five bits name its entry in the window buffer.
Tokens travel with the sequence number of the next single, which fixes their
place among the coincidences.

.. table:: Stages of pcp_coinc

   ================= ================ ===========================================================
   Stage             Module           Work in one clock
   ================= ================ ===========================================================
   Input             pcp_coinc_match  Takes up to two items into the input queue
   Prompt match      pcp_coinc_match  Compares the two oldest items with the open-window list and
                                      with each other, drops a single with 8 or more earlier
                                      partners, appends the kept singles and closes the windows
                                      that the later single has passed
   Delayed match     pcp_coinc_delay  Compares each live single with the LOOK = 10 delay-line
                                      entries past the end pointer of each epoch tag, moves the
                                      end pointers past the windows that have closed, pushes the
                                      new openers, counts DELAY_FULL against one credit count of
                                      64 shared by both tags
   Delayed rank      pcp_coinc_rank   Only when windows of both tags cover one single: registers
                                      them with their start order, ranks them a clock later, and
                                      the single then closes every window past the eighth
   Window scores     pcp_coinc_score  Energy sums and mask bits of the covered windows, then the
                                      running multiplicity and best live single of each window
                                      and the delayed multiplicity and best opener of each single
   Prompt scores     pcp_coinc_window Partner reads and sums, then the multiplicity and best
                                      partner of each single, updated by its later partners, and
                                      the time at which its decision is final
   Decision          pcp_coinc_emit   Decides up to two anchors once the proven time passes their
                                      decision time, with the policy of each opener
   Pick              pcp_coinc_emit   Looks at the masks of the next four anchors, with their set
                                      bits counted as they load, and picks up to two pairs, tokens
                                      or loss reports
   Build             pcp_coinc_emit   Reads the crystals and times of the picked pairs
   Epoch order       pcp_coinc_order  Routes items of the new epoch into the hold around a
                                      flagged time mark and counts the items that leave
   ================= ================ ===========================================================

The proven time is the latest time at or before which every single has left
the delayed match and has written its scores. It is the merge horizon, or the
time of the oldest single still in the input queue, the prompt match or the
delayed match. An anchor is decided once the proven time has passed its time
plus its own window, or plus the wider window of the two tags when a partner
of the other tag is involved.

The hand-over queue between the two match stages keeps the time, tag and
kind of its first two lanes in registers as well, selected by the take of the
delayed match, so the delayed match starts its compares from registers.

A window is entered in the delay line when its opener leaves the delayed
match, and is stored in its bank a clock later. A single that reaches it in
that clock reads it from the store register. The rank stage holds the single
for two clocks, which happens only around a commit that changes D.

The decision writes the masks of its anchors into registers, and the pick
window loads an anchor from those registers a clock later, with the number of
set bits counted as it loads. The pick therefore starts from registered masks
and counts, and the build stage reads the pair fields a clock after the pick.

Entries of the window buffer and of the delay lines are freed in order once
every pair that names them has been built, so no entry is reused while a
queued decision or pick still reads it. The input waits when the window
buffer, a delay line or the token queue has no room for the items in flight,
and while the delayed match holds a single (more than LOOK started windows of
one tag, or the rank stage).

.. table:: Storage of pcp_coinc, all in flops

   ========================= ================= ================== =============================
   Array                     Module            Entries x bits     Arrays and size
   ========================= ================= ================== =============================
   Input queue               pcp_coinc_match   8 x 121            one of 968 bits
   Open prompt windows       pcp_coinc_match   8 x 22             registers, 176 bits
   Hand-over queue           pcp_coinc_match   4 x 243            one of 972 bits
   Delay-line start times    pcp_coinc_delay   2 x 80 x 19        per tag, 10 banks of 8 rows,
                                                                  1,520 bits per tag
   Delay-line openers        pcp_coinc_delay   2 x 80 x 39        per tag, 10 banks of 8 rows,
                                                                  3,120 bits per tag
   Window scores             pcp_coinc_score   2 x 80 x 24        per tag, 1,920 bits per tag
   Window last hits          pcp_coinc_score   2 x 80 x 8         per tag, 640 bits per tag
   Delayed side of singles   pcp_coinc_score   32 x 82, 32 x 9    2,624 and 288 bits
   Single data               pcp_coinc_window  32 x 80            2,560 bits
   Prompt scores             pcp_coinc_window  32 x 24            768 bits
   Partner numbers           pcp_coinc_window  32 x 9 x 8         2,304 bits
   Decision times            pcp_coinc_window  32 x 48            1,536 bits
   Decided masks             pcp_coinc_emit    32 x 17            544 bits
   Token queue               pcp_coinc_emit    128 x 102          2 banks x 2 slices of
                                                                  3,264 bits
   Time-mark loss counts     pcp_coinc_emit    16 x 64            2 banks of 512 bits
   Epoch hold                pcp_coinc_order   64 x 96            2 banks of 3,072 bits
   Output queue              pcp_coinc_order   8 x 96             2 banks of 384 bits
   ========================= ================= ================== =============================

The two-lane queues (``pcp_coinc_fifo2``) put even and odd entries in two
banks, so the two entries written or read in a clock never share a bank, and
cut the entry into slices so that no array passes 4,096 bits. The epoch hold
and the output queue keep a compact item: kind, tag and time, then either the
crystals and TOF of a pair or the flag, sector, code and value of a token.

The unit has no parameter of the build, so the 4-sector and the 16-sector
builds contain the same coincidence unit.

.. table:: Measured figures of pcp_coinc

   ============================== ============================================ ==========================================
   Figure                         Value                                        Measured by
   ============================== ============================================ ==========================================
   Cells, registers, area         451,922 cells, 54,668 registers,             ``tools/synth.sh`` on ``rtl/coinc_synth.f``
                                  6,404,316 um2                                against ``syn/pcp_coinc.sdc``
   Worst setup slack, slow corner -0.37 ns, 25 failing endpoints, worst path   as above
                                  64 cells deep, from the hand-over head
                                  registers to the delay-line tail pointer
   Input rate, W = 8 ns, every    1.345 singles and 1.66 pairs per clock       ``make test-one T=coinc_rate``
   pair passing
   Input rate, W = 1 ns           1.638 singles per clock                      ``make test-one T=coinc_rate_input``
   ============================== ============================================ ==========================================

The unit does not yet meet the clock. Its worst paths lie in the delayed
match, from the time of a lane through the compares with the ten delay-line
entries, the count of passed windows and the take, to the tail and end
pointers of the lines. A run of the same design before the passed-window
counts were registered gave -0.01 ns on the same path, so the result moves
by some tenths of a nanosecond between runs. No make target synthesizes the
unit alone.

Beat source and gate tagger
---------------------------

.. table:: pcp_trigger ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_rtrig               in    logic                           Asynchronous
   i_local_time          in    time_t
   i_trigger_latency     in    coarse_t
   o_rwave_valid         out   logic                           Pulse
   o_rwave_time          out   time_t
   ===================== ===== =============================== ==================================

.. table:: pcp_beat_classifier ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_rwave_valid         in    logic                           From the selected source
   i_rwave_time          in    time_t
   i_local_time          in    time_t
   i_commit_guard        in    logic [31:0]
   i_r_active            in    r_settings_t
   i_r_pending_valid     in    logic
   i_r_pending           in    r_settings_t
   o_r_applied           out   logic                           Pulse; config copies pending to active
   o_event               out   beat_event_t
   o_event_valid         out   logic                           Pulse, no backpressure
   ===================== ===== =============================== ==================================

The classifier computes each beat's reciprocal with ``pcp_divider``. It has
about a quarter second between R-waves and a 48-clock divide, so it computes
the reciprocal of the pending settings as soon as they change and of the
active ones at reset.

.. table:: pcp_gate_tagger ports (parameter MAX_GATES)

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_items               in    item_t [LANES]
   i_valid               in    logic [1:0]
   o_ready               out   logic
   i_event               in    beat_event_t
   i_event_valid         in    logic                           Pushed into an 8-entry queue
   o_items               out   item_t [LANES]
   o_valid               out   logic [1:0]
   i_ready               in    logic
   o_counts              out   logic [9:0][31:0]               Beat counters, register order
   o_gate_counts         out   logic [MAX_GATES-1:0][3:0][31:0]
   ===================== ===== =============================== ==================================

The tagger emits the EPOCH item of the time-mark class after every flagged
time mark, and the EPOCH item of the R-wave class where the classifier's event
carries the commit. Its per-gate counts are kept in ``pcp_gate_counts``, fed by
registered events, so every count reaches its register one clock after the
coincidence passes.

Output
------

.. table:: pcp_listmode_fmt ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_items               in    item_t [LANES]
   i_valid               in    logic [1:0]
   o_ready               out   logic
   o_words               out   logic [1:0][63:0]               Lane 0 first
   o_word_valid          out   logic [1:0]                     Lane 1 only with lane 0
   i_word_ready          in    logic
   o_epoch               out   logic [31:0]
   o_counts              out   logic [1:0][31:0]               Prompts, delayeds formatted
   ===================== ===== =============================== ==================================

.. table:: pcp_dma_writer ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_words               in    logic [1:0][63:0]
   i_word_valid          in    logic [1:0]
   o_word_ready          out   logic
   AXI AW, W, B          -     -                               As at the top level, o_axi_*/i_axi_*
   i_enable              in    logic
   i_restart             in    logic                           Pulse
   i_ring_base           in    logic [63:0]
   i_ring_size           in    logic [31:0]
   i_rd_ptr              in    logic [31:0]
   i_watermark           in    logic [31:0]
   i_flush_timeout       in    logic [31:0]
   o_wr_ptr              out   logic [31:0]
   o_fill                out   logic [31:0]
   o_error               out   logic                           Sticky until restart
   o_error_event         out   logic                           Pulse
   o_idle                out   logic
   o_watermark_hit       out   logic
   o_counts              out   logic [3:0][31:0]               Drop prompts, delayeds, other; words
   ===================== ===== =============================== ==================================

Configuration
-------------

``pcp_config`` is the APB slave. It holds the shadow registers, the two
time-mark class banks indexed by epoch tag, the R-wave class active and
pending banks, the interrupt state and the host-interface registers, and it
reads the counters of the other units. A time-mark request writes the shadow
values into the bank of the new tag (``~o_tm_cur_tag``) and raises
``o_tm_pending``. The request computes T over at most 19 clocks, stepping
through the marks. ``i_tm_retire`` flips ``o_tm_cur_tag`` and clears the
pending state. An R-wave request copies the shadow into the pending bank and
raises ``o_r_pending_valid`` until ``i_r_applied``, which copies the pending
bank into the active one.

``pcp_timebase`` keeps local time with a 16-bit fraction and drives
``i_local_time`` of every unit. The low 32 bits add the step and a registered
carry selects between two copies of the high half, so local time is exact in
every clock.

The DMA writer keeps its ring distances in ``pcp_dma_distance`` and its drop and
word counters in ``pcp_dma_counter``, both split into registered halves for the
clock.
