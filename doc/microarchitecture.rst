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

ECG path
--------

The ECG path is a chain of four units beside the item stream. Samples pass
between them as single-clock pulses without backpressure, at most one every
128 clocks, so every unit must take a sample in any clock.

.. code-block:: text

   SPI pins ─► pcp_ecg_frontend ─► pcp_ecg_clockfit ─► pcp_rwave_filter ─► pcp_rwave_detector ─► pcp_beat_classifier
               (ecg_raw_t)          (ecg_sample_t)                             (R-waves, lead-off)

``ecg_raw_t`` carries the value, the index, the arrival time and the missing
and lead-off flags of one sample. ``ecg_sample_t`` adds the fitted time (stamp) and
the fitted period, and replaces the arrival time. The lead-off flag is the
state after the sample, so the detector sees lead-off entry and recovery on
the timed stream, and reports each entry to the classifier with its time.

.. table:: R-wave source ports of pcp_beat_classifier

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_trigger_valid       in    logic                           Pulse from pcp_trigger
   i_trigger_time        in    time_t
   i_ecg_rwave_valid     in    logic                           Pulse from pcp_rwave_detector
   i_ecg_rwave_time      in    time_t
   i_leadoff_valid       in    logic                           Pulse at a lead-off entry
   i_leadoff_time        in    time_t                          t_L
   ===================== ===== =============================== ==================================

``ecg_filtered_t`` passes from the filter to the detector once per sample. It
holds the anti-aliased full-rate value, the band-passed 500 Hz value with its
valid flag (every fourth sample), and the timed sample that the values are
aligned to. Its value fields may be redefined by the filter's designer.

.. table:: pcp_rwave_filter and pcp_rwave_detector ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in                                    Both units
   i_restart             in    logic                           Both; pulse when ECG_CTRL.ENABLE is set
   i_sample              in    ecg_sample_t                    Filter, from the clock fit
   i_sample_valid        in    logic                           Filter
   o_filtered            out   ecg_filtered_t                  Filter
   o_filtered_valid      out   logic                           Filter
   i_filtered            in    ecg_filtered_t                  Detector
   i_filtered_valid      in    logic                           Detector
   i_settings            in    r_settings_t                    Detector, active R-wave class
   o_rwave_valid         out   logic                           Detector, pulse
   o_rwave_time          out   time_t                          Detector, R time
   o_leadoff_valid       out   logic                           Detector, pulse at a lead-off entry
   o_leadoff_time        out   time_t                          Detector, t_L
   o_template_valid      out   logic                           Detector, ECG_STATUS.TEMPLATE
   o_counts              out   logic [1:0][31:0]               Detector, RWAVES and RELEARN
   ===================== ===== =============================== ==================================

The units that divide (the clock fit, the peak refinement and the classifier)
each use an instance of the common sequential divider ``pcp_divider``.

R-wave filter and detector
~~~~~~~~~~~~~~~~~~~~~~~~~~

``pcp_rwave_filter`` works on one sample at a time. It ranks the nine values
of the median window in one clock and takes the median in the next, then runs
the 33 anti-alias products and, on every fourth sample, the 59 band-pass
products through one 24x18 multiplier, with operand, product and sum
registers. The anti-alias output is registered and the two hum sums are
updated in the two clocks after it.
A sample with a band value takes 105 clocks from input to record, the others
about 45. The delay lines are shift registers in flops: nine raw values, 33
median outputs, 59 decimated values (1,416 bits), 40 anti-alias outputs and
33 first hum sums (990 bits).

``pcp_rwave_detector`` holds the control (learning, bootstrap, peak search,
refractory period, lead-off, counters) and four parts:

.. table:: Parts of the R-wave detector

   ===================== ===================================================================
   Part                  Content
   ===================== ===================================================================
   ``pcp_rwave_ncc``     Band line of 72 samples (1,728 bits), template sums of 64 x 27 bits
                         (1,728 bits), exact energy, one 24x24 multiplier; 66 products per
                         band sample (two squares and the cross sum), 64 for the template
                         energy
   ``pcp_rwave_metric``  Threshold and candidate comparisons on 24-bit mantissas with
                         exponents, five products on one 24x24 multiplier, 12 clocks
   ``pcp_rwave_refine``  History of the hum sums in ``pcp_ram_1p`` (512 x 64, one write and
                         one read per sample), the 11-entry window and its copy taken at
                         each band record, the parabola divider (47 by 39 bits) and the
                         lag-times-period product as two 24x24 products
   ``pcp_divider``       The declared peak's metric (41 by 24 bits)
   ===================== ===================================================================

A band record is judged about 85 clocks after it arrives, and an R-wave
leaves at most 149 clocks after its band record, so the detector keeps up
with a sample every 128 clocks. The window copy is needed because at that
rate the next record shifts the window before the declaration is made. The
template is the accumulated sum scaled by a shift on the fly, so no second
template array is kept.

The floating-point model ``dv/rwave/rwave_model.py`` follows the detector's
rules and serves for tuning (``dv/rwave/tune.py``); the tests check the
design against SciPy, their own exact sums and the generator's true peaks.

The detection runs score the filter and detector on 500 synthetic beats each
against the detection targets (sensitivity and positive predictivity at
least 99.5 %, at least 99 % of R times within 1 ms, every report within
160 ms of the true peak). All four pass:

.. table:: Detection runs

   ============== ====== ===== ============ ============ =========== =============
   Make target    Missed False Sensitivity  Positive     Within 1 ms Worst latency
                                            predictivity
   ============== ====== ===== ============ ============ =========== =============
   ecg_detect_1   0      0     100.000 %    100.000 %    99.800 %    133.7 ms
   ecg_detect_2   1      0     99.798 %     100.000 %    100.000 %   132.8 ms
   ecg_detect_3   0      1     100.000 %    99.800 %     100.000 %   133.3 ms
   ecg_detect_4   2      1     99.593 %     99.796 %     99.796 %    132.7 ms
   ============== ====== ===== ============ ============ =========== =============

The margin is small: one more missed beat in ecg_detect_4 would miss the
sensitivity target. The losses are those listed in the known issues (a P
wave, the beat before a lead-off, a fall and a rise in amplitude).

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
