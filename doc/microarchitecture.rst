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

The merge keeps one pending stale and one pending recovery marker per sector
(``stale_pend_r``, ``recover_pend_r``). To keep a sector to one marker at a
time, it returns ``o_marker_busy`` for each sector, high from the clock in
which ``i_stale`` rises or ``i_rejoin`` pulses until the marker has been loaded
into the output lanes. While it is high the ingress makes no stale declaration,
and a stale sector holds TREADY low instead of rejoining. The busy bit includes
the event's own first clock because the pending bit is set a clock later. A
stalled merge output therefore backpressures a rejoining sector for as long as
the stall lasts, and a silent sector whose recovery marker is still pending
keeps holding back the frontier until that marker leaves.

The epoch tag of a beat is decided in its first clock in stage 1. The stage 2
values of that clock, the tag and its settings among them, are kept in a
register that feeds stage 2 when the beat moves later, so a stall cannot
change them. The same register starts two more stages that never stall, in
which the beat's watermark or disorder term is formed again. Each term raises a
tag horizon four clocks after its beat was accepted, and the commit counts as
passed a clock after the tag horizon is past ``T + 2048``, so a beat accepted
five clocks after another always sees that beat's term. The tag horizon takes
the rejoin time at a rejoin, which counts at once for the rejoining beat, and
never takes a forced release. It can run ahead of ``o_horizon`` while the
merge holds the pipeline.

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
   i_marker_busy         in    logic                           Holds a stale declaration or rejoin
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
   o_marker_busy         out   logic [N_SECTORS]               A marker of the sector is pending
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

.. table:: pcp_beat_classifier ports (the R-wave source ports are listed under ECG path)

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_local_time          in    time_t
   i_commit_guard        in    logic [31:0]
   i_r_active            in    r_settings_t
   i_r_pending_valid     in    logic
   i_r_pending           in    r_settings_t
   i_record_count        in    logic [3:0]                     Records in the tagger's queue
   o_r_applied           out   logic                           Pulse; config copies pending to active
   o_event               out   beat_event_t
   o_event_valid         out   logic                           Pulse, no backpressure
   o_refractory_count    out   logic [31:0]                    ECG counter 5, REFRACTORY
   ===================== ===== =============================== ==================================

``pcp_beat_mark_search`` follows the next time mark after local time and, for
a commit with no beat open, sums the gap from the request to a candidate mark
and the mark after it, a half of each sum per clock. The classifier holds the
candidate and the request time over its three search states and reads the
guard test in the last.

In ``pcp_beat_arrival`` each R-wave input is registered with the active
BEAT_SOURCE and the low half of its distance from the last R-wave taken. In
the next clock both refractory rules are checked, and an R-wave that fails
one is counted a clock later. The clock rule uses a counter of clocks since the last
R-wave taken that stops at RR_SETTLE. An R-wave that passes is held for the
sequencer, which takes one R-wave, lead-off or missed-beat decision at a time
in a few clocks. Because taken R-waves are at least RR_SETTLE clocks apart and
the sequencer never waits that long, one hold register is enough. A lead-off
has a hold register of its own and is served in arrival order with the
R-wave.

Whether an R-wave applies a pending R-wave class commit is decided by the
pending state in the clock in which it reaches the classifier. A trigger
R-wave arrives three clocks after the input edge k at which ``i_rtrig`` is
first sampled high, so a commit whose request completes at edge k, k+1 or
k+2 is applied at that R-wave.

A closed beat is a ``beat_event_t`` of kind MISSED whose verdict is MISSED or
LEAD_OFF. The tagger writes that verdict and counts it as MISSED or LEADOFF.

The RR history is kept in ``pcp_beat_history``. The bin index of an interval
is its estimate ``(RR * 140,736) >> 32``, corrected down by one when the
estimate times 30,518 exceeds RR. It is checked on both sides of every bin
edge and at random values by ``make test-one T=beat_history_bins``. The last
128 bins are a ring and the 256 counts of 8 bits are flops (1,024 and 2,048
bits). A new interval takes three clocks for its bin, one to remove the bin
that leaves and one to add its own. The median walk then reads four bins a
clock and adds them in the next clock to a running count, and stops at the
first bin where the count reaches ``floor((n + 1) / 2)``. The median is ready
at most 73 clocks after the interval is pushed, with the median in the last
bin (measured by ``make test-one T=beat_history_bins``).

``pcp_beat_band`` holds the band limits for the active settings and the gate
reciprocal for the settings of the next beat, each with the inputs it was
computed from. When the inputs change (a new median, a commit request or an
applied commit), the median is multiplied by both percentage factors, one
factor bit per clock with a 32-bit add each, and the limits are divided by 100
on one ``pcp_divider`` and the reciprocal on another. The classifier takes an
R-wave only when both match their inputs. Both are ready at most 150 clocks
after an interval is pushed (measured by ``make test-one
T=beat_adaptive_band``), well within RR_SETTLE. The reciprocal uses the pending settings when a commit is pending
that the R-wave will apply, and the active settings when the tagger's queue
has no room for the commit's record.

.. table:: pcp_gate_tagger ports (parameter MAX_GATES)

   ===================== ===== ================================= ==================================
   Port                  Dir   Type                              Description
   ===================== ===== ================================= ==================================
   i_clk, i_rst_n        in
   i_items               in    item_t [LANES]
   i_valid               in    logic [1:0]
   o_ready               out   logic
   i_event               in    beat_event_t
   i_event_valid         in    logic                             Pushed into an 8-entry queue
   o_record_count        out   logic [3:0]                       Records queued, to the classifier
   o_items               out   item_t [LANES]
   o_valid               out   logic [1:0]
   i_ready               in    logic
   o_counts              out   logic [10:0][31:0]                Beat counters, register order
   o_gate_counts         out   logic [MAX_GATES-1:0][3:0][31:0]
   ===================== ===== ================================= ==================================

The tagger emits the EPOCH item of the time-mark class after every flagged
time mark, and the EPOCH item of the R-wave class where the classifier's event
carries the commit. The last entry of its record queue is kept for a record
that carries a commit, and the classifier applies a commit only when the
queue count, plus its own record still in flight, leaves room for it. A
record with a commit is therefore never dropped, and the formatter's epoch
number stays equal to the count of applied commits. Its per-gate counts are kept in ``pcp_gate_counts``, fed by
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
each use an instance of the common sequential divider ``pcp_divider``. It
takes one quotient bit per clock in non-restoring form, so a step is one
adder of the divisor width plus two bits with no select after it, and a last
clock corrects a negative remainder. A divide of an N-bit numerator takes
N + 1 clocks from start to done.

R-wave filter and detector
~~~~~~~~~~~~~~~~~~~~~~~~~~

``pcp_rwave_filter`` works on one sample at a time. It ranks the nine values
of the median window in one clock and takes the median in the next, then runs
the anti-alias filter and, on every fourth sample, the band-pass filter on one
multiplier. Both filters are symmetric, so taps k and N-1-k are added before
they are multiplied, which leaves 17 anti-alias and 30 band-pass steps. A step
passes six registers:

.. table:: Filter multiply-accumulate pipeline

   ========== ================================================================
   Register   Content
   ========== ================================================================
   Taps       The two taps and the coefficient, selected by the step count
   Operand    The 25-bit tap sum, and the coefficient as two signed 9-bit
              digits (the high digit adds the sign bit of the low one)
   Parts      The two 25x9 partial products
   Product    Their sum, 43 bits
   Low half   Bits 23 to 0 of the 48-bit sum and their carry
   High half  Bits 47 to 24, with the carry of the step before
   ========== ================================================================

The low half starts each filter at 2^16, so the rounding needs no add and the
output is the saturated sum shifted right by 17. The anti-alias output is
registered, the first hum sum and the difference for the second are formed in
the next two clocks, and the second hum sum in the clock after. In ``make
test-one T=rwave_ncc_basic``, which prints them, a sample with a band value
takes 69 clocks from input to record and the others 32. The delay lines are
shift registers in flops: nine raw values, 33 median outputs, 59 decimated
values (1,416 bits), 40 anti-alias outputs and 33 first hum sums (990 bits).

``pcp_rwave_detector`` holds the control (learning, bootstrap, peak search,
refractory period, lead-off, counters) and four parts:

.. table:: Parts of the R-wave detector

   ===================== ===================================================================
   Part                  Content
   ===================== ===================================================================
   ``pcp_rwave_ncc``     Band line of 72 samples (1,728 bits), template sums of 64 x 27 bits
                         (1,728 bits), exact energy, one multiplier; 66 products per band
                         sample (two squares and the cross sum), 64 for the template energy
   ``pcp_rwave_metric``  Threshold and candidate comparisons on 24-bit mantissas with
                         exponents, five products on one multiplier in 5 clocks each,
                         27 clocks in all
   ``pcp_rwave_refine``  History of the hum sums in ``pcp_ram_1p`` (512 x 64, one write and
                         one read per sample), the 11-entry window and its copy taken at
                         each band record, the parabola divider (46 by 37 bits) and the
                         lag-times-period product as six 19x8 products, one a clock
   ``pcp_divider``       The declared peak's metric (41 by 24 bits)
   ===================== ===================================================================

The multipliers of the correlation and the metric form a 24x24 product from
three 24x8 partial products in one clock (the top digit signed in the
correlation), add two of them in the next and the third in the clock after.
The correlation then adds each product to its energy or cross sum in halves of
27 and 28 bits, the high half a clock after the low one, and subtracts the
square that leaves the window as its complement with a carry in.

The detector registers the settings it uses, and forms their products with
the state a clock later. Its wide sums are split in the same way: the
candidate's R time (the 48-bit stamp less the lag of 228 samples), the
refractory and guard comparisons, the blended energy reference and the
energy gate. These terms change only at band records, declarations and
reported R-waves, and settle within a few clocks, long before the next band
sample is judged. The blended energy reference is written three clocks after
the declaration, once its sum has settled.

In ``make test-one T=rwave_ncc_basic`` a band record is judged at most 101
clocks after it arrives and an R-wave leaves at most 174 clocks after its band
record, so the detector keeps up with a sample every 128 clocks. The window
copy is needed because at that rate the next record shifts the window before
the declaration is made. The template is the accumulated sum scaled by a
shift on the fly, so no second template array is kept.

The floating-point model ``dv/rwave/rwave_model.py`` follows the detector's
rules and serves for tuning (``dv/rwave/tune.py``); the tests check the
design against SciPy, their own exact sums and the generator's true peaks.
ECG front end
~~~~~~~~~~~~~

.. table:: pcp_ecg_frontend ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_enable              in    logic                           ECG_CTRL.ENABLE
   i_spi_div             in    logic [7:0]                     SPI_DIV
   i_settings            in    r_settings_t                    Active R-wave class, lead-off fields
   i_local_time          in    time_t
   o_sclk, o_cs_n,       out   logic                           Registered; pcp_top gates them
   o_mosi                                                      with the reset input
   i_miso                in    logic
   i_drdy_n              in    logic                           Asynchronous
   i_line                in    fit_line_t                      Latest fit line
   i_line_update         in    logic                           Pulse when the line changes
   o_raw                 out   ecg_raw_t
   o_raw_valid           out   logic                           Pulse, up to one per clock
   o_restart             out   logic                           Pulse when an enable starts
   o_leadoff             out   logic                           ECG_STATUS.LEAD_OFF
   o_leadoff_event       out   logic                           Pulse at a lead-off entry
   o_idle                out   logic                           ECG_STATUS.IDLE
   o_counts              out   logic [3:0][31:0]               SAMPLES, MISSING, OVERRUN, LEADOFF
   ===================== ===== =============================== ==================================

The data-ready line passes a two-stage ``pcp_sync`` that resets low, so a line
held low through reset gives no edge. A two-stage delay line of local time
gives the time of the edge that the synchronizer saw two clocks earlier.

The front end has three parts. A control state machine runs OFF, START, RUN,
DRAIN and STOP. The SPI engine sends one frame at a time from a 24-bit shift
register and a half-period counter loaded with SPI_DIV at the frame start. The
timeline assigns indices. It holds one pending arrival, the next index and the
deadline in 48.16. In each clock it either gives the index to the pending
arrival (timed, or an overrun while a DATA frame is busy) or declares it
missing once the delayed local time is past the deadline. In the next clock it
adds P to the deadline and one to the next index. A line is registered at the
input, and its update rebuilds the deadline by adding P once per clock for
each index between the line's index and the next one (at most 15, by
assertion). The timeline waits meanwhile, so no arrival is judged against a
stale deadline.

The deadline is held in two 32-bit halves, and the high half takes the carry
of the low half one clock later. The timeline also waits for the step of the
last decision and for that carry, so no compare of the 48-bit times runs into
an adder. A decision therefore takes three clocks, far below the 128 clocks
of a sample. The counters count from registered events, one clock after the
sample leaves or the lead goes off.

Assigned indices wait in a four-entry ``pcp_fifo`` for the value of their DATA
frame. An untimed entry leaves at once with the last value, and a timed one
when its frame has ended. The lead-off runs and the counters are updated as
samples leave.

Clock fit
~~~~~~~~~

.. table:: pcp_ecg_clockfit ports

   ===================== ===== =============================== ==================================
   Port                  Dir   Type                            Description
   ===================== ===== =============================== ==================================
   i_clk, i_rst_n        in
   i_restart             in    logic                           Empties the unit
   i_raw                 in    ecg_raw_t
   i_raw_valid           in    logic                           Into a four-entry queue
   o_sample              out   ecg_sample_t
   o_sample_valid        out   logic                           Pulse
   o_line                out   fit_line_t                      Latest fit line, to the front end
   o_line_update         out   logic                           Pulse
   o_fit_valid           out   logic                           ECG_STATUS.FIT_VALID
   o_fit_period          out   logic [47:0]                    Of the latest sample
   o_fit_time            out   time_t                          Of the latest sample
   o_fit_index           out   logic [31:0]                    Of the latest sample
   ===================== ===== =============================== ==================================

The sums are kept around a moving origin, the index of the sample in the
update stage, so the index terms stay small without any multiplication when
the origin moves. With u = x - k for the sample with index k:

.. table:: Window state

   ============ ========= =====================================================
   Quantity     Width     Notes
   ============ ========= =====================================================
   N            13        0 to 4,096
   sum u        26 signed -4,096 x 8,191 to 0
   sum u^2      39        Below 2^38
   sum y        80        Unwrapped arrival time, modulo 2^80
   sum u y      80        Modulo 2^80
   dist         14        k minus the oldest index, below 8,192 between samples
   ============ ========= =====================================================

Moving the origin one index on is ``sum u -= N``, ``sum u^2 += 2 |sum u| + N``
and ``sum u y -= sum y``. The y sums are kept modulo 2^80. Dxx and Dxy do not
change under a shift of y, so they come out exact from the modular sums as
long as they fit. The newest sample enters at u = 0 and leaves the u sums as
they are. The oldest leaves at u = -dist, which takes dist^2 and dist * y from
a multiplier.

The arrival times and the low 16 index bits of the window are held in one
``pcp_ram_1p`` of 4,096 x 64 bits, used as a ring. The slot that the newest
sample takes holds the oldest when the window is full. After a removal the
next slot is read for the new oldest index.

A timed sample passes four stages, each with its own arithmetic and a
register set towards the next, so four samples can be in the unit at once.

.. table:: Stages

   ========= ============================================================ ========
   Stage     Work                                                         Clocks
   ========= ============================================================ ========
   Update    Move the origin, unwrap and add the newest, remove the        68
             oldest (two 14-step products), write the slot
   Moments   N sum u^2, (sum u)^2, N sum u y, -sum u sum y and N y_n on     123
             one sequential multiplier, giving Dxx, Dxy and sum(y - y_n)
   Slope     ``pcp_divider`` of 94 by 50 bits                              123
   Intercept P sum u on the multiplier, ``pcp_divider`` of 72 by 14         126
             bits, then the stamp and the output spacing
   ========= ============================================================ ========

The clock counts are the longest busy runs of each stage for one timed sample
at a sample every 128 clocks, wait for the next stage included (``make
test-one T=ecg_rate``, which prints them). Every stage is below 128 clocks, so
the unit keeps up with the highest rate.

The multiplier, ``pcp_ecg_multiplier``, takes one multiplier bit per clock
into an 80-bit accumulator held in carry-save form, so a step is one full
adder deep. Its sum and carry words are added a quarter (20 bits) per clock
after the last bit, four clocks before the product is done.

Every add or subtract wider than 32 bits (the 80-bit sums, the 48-bit time
differences, Dxx, the divider numerators, the fit line and the rounded stamp)
is made in four parts over four clocks, low part first, with the carry of each
part in a register. Its operands stay unchanged until the last part is made.
The moments stage takes each product that ends Dxx, Dxy or sum(y - y_n) into a
register at its done, and makes the add while the next product is formed.
A sample
without an arrival, or one with N below 2, passes every stage in a clock or
two and follows the line that the intercept stage holds. The front end can
pass up to three samples in successive clocks when missing or overrun samples
wait behind a read, and the clock fit's input queue takes them. Its output
keeps the 128-clock spacing of the ECG path, so a burst waits in the
intercept stage.

Resources: the slot RAM maps onto four RM_IHPSG13_1P_4096x16 macros. The
register declarations of the elaboration report of ``make elab`` (default
build) add up to 4,934 bits in the clock fit and 1,217 in the front end, the
arrays of the input queues included. The 106-bit input queue of four
entries and the 82-bit index queue of four entries are the largest arrays in
flops.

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

The writer is built from three modules.

.. table:: Modules of the DMA writer

   ================== ==========================================================================
   Module             Work
   ================== ==========================================================================
   pcp_dma_pack       Input pair FIFO, admission of each word against the room limits, loss
                      marker words, packing into 128-bit beats, flush padding and the idle count
   pcp_dma_burst      Beat and class FIFOs, burst issue with its address, write data, write
                      responses, outstanding bursts and the words lost after packing
   pcp_dma_writer     Start, restart and error state, ring offsets, room and fill distances,
                      loss counts since the last marker, register counters and the status outputs
   ================== ==========================================================================

The writer computes the four room flags from its ring offsets and hands them
to the packing, which returns the words it accepted in each clock. Words are
conserved in each module on its own: the packing checks that words taken and
marker words equal the words packed, dropped or still held, and the burst
module that the words pushed equal those written, lost or still in its FIFOs
and bursts.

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
