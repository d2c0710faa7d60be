Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who read only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second review of the
plan later added the cases R2-1 to R2-6, and a review of the pipelined
coincidence unit the cases CR-01 to CR-05. A review of the delayed match in
three stages added DM-01 to DM-03, and the case DM-04 comes from a commit
that narrows W. Each row gives the failing case, its
severity, the fix now in the specification or the reason for none, and the
test or run that covers it. A row whose test is not yet written says so.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - At 96 Mcps of uniform randoms with every sector pair passing, a 4 ns
       window gives about 32 M prompts and 27 M delayeds per second and 8 ns
       about twice that, against one enumerated pair per clock shared by both
       kinds and one word per clock at the formatter.
     - high
     - Separate prompt and delayed enumerators, mask checked in parallel so
       that singles without pairs cost no clock, two items per clock through
       tagger and formatter and one AXI beat per clock at the DMA writer.
       The throughput test states its traffic mix and mask.
     - coinc_rate, merge_rate_16, dma_half_ready_rate, top_throughput,
       top_stress_8ns
   * - DR-02
     - A delayed window was paired like a prompt group. With opener P at t0
       and a true pair Q, R in its delayed window, QR came out as a delayed
       as well as a prompt, and PQ got a TOF of -201 ns.
     - high
     - A delayed window pairs only with its opener, the TOF is taken against
       the opener shifted by D, and the policy acts on the count of live
       singles.
     - coinc_delayed_opener_only
   * - DR-03
     - An R-wave class commit could stay pending for ever when no R-wave
       comes (lead off, or a switch to the external trigger), blocking every
       later shadow write.
     - high
     - The class applies at the next beat boundary, which includes a
       missed-beat or lead-off close and, with no beat open, the next time
       mark.
     - beat_rclass_commit, beat_leadoff, top_rclass_commit, top_reconfig_load,
       top_reconfig_load_2 to top_reconfig_load_4, top_ecg_reconfig,
       top_ecg_reconfig_lead
   * - DR-04
     - A 3-beat flush at ring offset 0 shifted every later burst by 48
       bytes, so bursts crossed 4 KB and the ring end.
     - high
     - Bursts never cross a 256-byte boundary, the burst after a flush ends
       at the next boundary, ring base and size are multiples of 256.
     - dma_flush_realign
   * - DR-05
     - A coincidence 30 ms after R-wave n is tagged with beat n-1 when beats
       start at R + GATE_DELAY.
     - high
     - Kept by decision, because the R-wave is known only after the detection
       latency and the list-mode of that delay cannot be held on chip. A beat
       runs from R + GATE_DELAY like a trigger delay, the specification gives
       the latency budget, and the R-wave word carries the true R time.
     - beat_gate_delay_shorten, top_rclass_commit
   * - DR-06
     - A stale sector could never rejoin, because its horizon trails local
       time while the frontier follows local time.
     - high
     - The sector rejoins at once with its horizon restarted at the frontier,
       and only its singles at or before that point are dropped.
     - merge_stale_rejoin, ingress_stale_long_silence, top_stale_window,
       top_stale_open_window
   * - DR-07
     - With offsets of +8 ns in the old bank and -8 ns in the new, a single
       raw at T-4 ns lands after T with old calibration and one raw at T+2 ns
       before T with new calibration, so groups mixed epochs.
     - high
     - One epoch tag per single from its raw timestamp, calibration and
       energy window by tag, pair settings by the opener's tag, output ordered
       by epoch.
     - ingress_bank_swap_tags, ingress_tag_stall, top_commit_tm,
       top_reconfig_load, top_reconfig_load_2 to top_reconfig_load_4
   * - DR-08
     - A write error with seven bursts in flight lost up to 256 words without
       a count, and a full ring could drop an epoch marker or half a
       two-word item.
     - high
     - Markers are never dropped (ring reserve, stall only past it),
       coincidences are dropped whole and counted, after an error everything
       is dropped and counted, and a loss marker follows the restart.
     - dma_ring_full, dma_error_outstanding, top_ring_overflow, top_axi_error
   * - DR-09
     - A fixed output hold had no size and deadlocked when full, because the
       stopped input also stopped the horizon.
     - high
     - Completion follows key order within an epoch, so only the new epoch's
       items after a time-mark commit wait, and a full hold closes the old
       epoch's delayed windows early and counts them.
     - coinc_epoch_hold
   * - DR-10
     - A linear-phase band-pass at 2 kSPS that removes baseline wander needs
       about 1,650 taps and 412 ms of delay.
     - high
     - Anti-alias and decimate first, band-pass at 500 Hz, and refine the
       peak on the full-rate signal. The latency budget is 160 ms and the
       specification gives the smallest legal GATE_DELAY.
     - rwave_filter_scipy, ecg_detect_1 to ecg_detect_4, top_ecg_beats_1 to
       top_ecg_beats_4
   * - DR-11
     - 2,000 beats at 128 clocks a sample is about 4e8 clocks at top level.
     - medium
     - Run the detector below the SPI port in four parallel seeds and keep a
       short top-level run with the SPI.
     - ecg_detect_1 to ecg_detect_4, top_ecg_beats_1 to top_ecg_beats_4
   * - DR-12
     - The 32-entry sorter is free of forced releases only to about 10 Mcps
       in one sector.
     - medium
     - SORTER_DEPTH is a parameter and the specification states the limit.
     - ingress_sorter_rate
   * - DR-13
     - A sorter releasing a single equal to its horizon let a higher sector's
       equal-time single pass a lower sector's.
     - medium
     - A horizon promises later singles strictly after it.
     - merge_ties
   * - DR-14
     - A missed beat judged on local time misclassified an R-wave detected
       just after the limit.
     - medium
     - The miss is decided once local time passes the limit plus the
       detection latency bound.
     - beat_missed, top_missed_beats, top_missed_close_mark
   * - DR-15
     - Unused merge leaves given an infinite horizon stall the merge for half
       of each wrap.
     - medium
     - Unused leaves are excluded like a stale sector.
     - merge_unused_leaves_4, merge_unused_leaves_5
   * - DR-16
     - A commit that shortened GATE_DELAY by more than one RR put a beat start
       before the previous one.
     - medium
     - A beat start is never placed before the previous one.
     - beat_gate_delay_shorten
   * - R2-1
     - Non-overlapping groups never form some pairs inside the window. With
       W = 4 ns and singles at 0, 3 and 5 ns, the pair (3, 5) was never
       formed, and delayeds underestimated the randoms in the prompts.
     - high
     - Every single opens its own prompt and delayed window. A multiple is a
       single with more than one partner, and the limit of 8 applies to open
       windows.
     - coinc_sliding_window
   * - R2-2
     - Idle-beat watermarks ignored the calibration offset, so a single raw
       just after the watermark with a negative offset was dropped as late.
     - high
     - The watermark term of the horizon is the watermark minus 2048, the
       largest negative offset.
     - ingress_watermark_offset
   * - R2-3
     - A stale sector's horizon never passed a commit's T, so the time-mark
       class stayed pending and every later commit and table access was
       refused.
     - high
     - The class retires when the coincidence unit releases the flagged mark.
       A stale sector is excluded from the frontier and its late singles are
       dropped on rejoin, so it holds nothing pending.
     - top_stale_commit
   * - R2-4
     - A sector silent for more than half the 48-bit range (563 s) kept its
       old horizon, which then compared as later than its new singles, and
       they were dropped for minutes.
     - high
     - A stale sector's latest timestamp and horizon are discarded, and both
       restart from the frontier on rejoin.
     - ingress_stale_long_silence, merge_stale_rejoin
   * - R2-5
     - After a write error on the first of eight outstanding bursts, the
       words already issued were lost without a count.
     - high
     - The writer keeps per-burst counts by type and counts the failed burst
       and every later one.
     - dma_error_outstanding
   * - R2-6
     - Near a flagged time mark, output ordered by epoch could carry an old
       delayed keyed after a new beat start ahead of a new prompt keyed
       before it, so no insertion point tags both correctly.
     - high
     - The tagger keeps the previous beat's number, start and gate width and
       chooses by each coincidence's key, and the record goes before the
       first item that must follow it.
     - beat_epoch_boundary, top_commit_mark_rwave, top_reconfig_load,
       top_reconfig_load_2 to top_reconfig_load_4
   * - CR-01
     - Per-single state indexed by sequence number could be overwritten. With
       DISCARD, W = 4 ns and the output ready on half the clocks, a pair
       (a, b) waits behind the output while partnerless singles enter, and
       the single 64 places after a overwrites the multiplicity of a before
       the pair is decided.
     - high
     - Per-single state sits in a ring of 32 slots (``pcp_coinc_ring``). A
       slot is freed once its prompt window has closed and every anchor up to
       the last single matched while it was open is decided, and the input
       waits only on that ring. An opener's delayed state lives in its
       delay-line slot, which is freed the same way.
     - coinc_cr01_slot_reuse
   * - CR-02
     - The candidate queue could stop the input for good. Eight singles in
       8 ns anchor up to about 92 records (twice that around a commit), which
       fill a 64-record queue before its head can be decided, so enumeration
       and match stop.
     - high
     - A partner buffer of 32 entries lies between the delayed match and the
       enumeration, and multiplicity and best partner are computed at the two
       match stages, so the match runs ahead of a full candidate queue.
     - coinc_cr02_queue_deadlock, coinc_cr02_two_epoch_windows
   * - CR-03
     - A decision could read state that was not yet final. When the merge
       delivers c' (inside the delayed window of opener a) and a far single x
       in one beat, x makes (a, c) decidable before c' reaches the delayed
       match, and DISCARD emits (a, c) with m(a) read as 1.
     - high
     - A record is decided once the slots that its verdict reads are final,
       which are the ring slots of both singles of a prompt pair and the
       delay-line slot of a delayed opener. A window writes its final state
       when it closes. The state is read in the clock after the decision, so
       it also holds the writes of the decision's own clock, and an assertion
       checks that it is final. A live single's delayed state is final when
       it leaves the delayed match and travels in its records.
     - coinc_cr03_final_state
   * - CR-04
     - At 96 Mcps nearly every single opens a delayed window, which gives the
       delay line and the queues 1.5 writes and 1.5 reads a clock. In
       single-port macros the unit would fall to one single a clock.
     - high
     - The delay lines and the queues stay in flops. Each two-lane queue puts
       even and odd entries in two banks under 4,096 bits each, so two
       entries are written and read a clock.
     - coinc_cr04_delay_rate, coinc_cr_rate_8ns
   * - CR-05
     - The delay-line limit differed from the specification. With D = 256 ns,
       W = 8 ns and an opener every 4 ns, the 65th opener is DELAY_FULL in one
       line of 64 but fits in per-tag lines, and 50 old and 20 new openers
       around a commit differ the same way.
     - high
     - 64 credits are shared by both tags. Each credit returns when its
       delayed window closes (passed, full, closed past the eighth, or closed
       by a full epoch hold), and the specification lets it be taken again
       from the sixth single after the one that closed it. The admission
       holds each returned credit back by place until it has reached that
       single, so one pool and eight held counts replace the pool, deferred
       and early counts.
     - coinc_cr05_shared_credits, coinc_credit_return,
       coinc_credit_return_second_lane, coinc_credit_return_dropped
   * - DM-01
     - The window list could lock the admission. One tag, D = 32 ns,
       W = 4 ns, 8 slots per list: openers at 0, 2, ..., 16 ns, then a single
       c at 48 ns with the input backlogged. The eight first windows fill the
       slots, six of them ending before c, and the ninth, which covers c,
       cannot be loaded, so c waits while only its own resolve would free
       the six slots.
     - high
     - A live single that waits passes the compare and resolve stages as a
       probe, which closes the windows it has passed once the lanes ahead of
       it have resolved, and gives their credits back at its place. A window
       still in its line that ends before the single in lane 0 is closed
       there without a slot.
     - coinc_dm01_eleven_openers, coinc_dm01_sixteen_openers,
       coinc_dm01_nine_openers, coinc_dm01_nine_openers_token
   * - DM-02
     - With resolve two clocks after admission a credit cannot be given back
       two places after its closer. With all 64 entries taken, the opener two
       places after the closer finds the entry free in the model and taken
       in the hardware.
     - medium
     - The specification sets RETURN_PLACES = 6, three clocks of two singles.
       Every single, dropped or not, passes the admission as a lane and
       counts as a place, and returned credits are held back by place.
     - coinc_dm02_delay_places, coinc_credit_return,
       coinc_credit_return_second_lane, coinc_credit_return_dropped,
       coinc_credit_return_dropped_second_lane
   * - DM-03
     - A horizon close at the idle input could overtake a live single still
       in compare or resolve. The opener at 0 has its window at [32, 36] ns,
       the last single c at 36 ns is admitted at clock n, the horizon at
       38 ns closes the window at n + 1 with a multiplicity of 0, and the
       resolve of c at n + 2 finds it closed.
     - medium
     - The horizon travels through admission, compare and resolve as a lane
       behind the last single and closes in the resolve stage. The credit of
       a window it closes is given back by the next live single.
     - coinc_dm03_burst_close, coinc_dm03_burst_close_second_lane
   * - DM-04
     - The unit could stop for good around a commit that narrows W. With W
       from 8 ns to 1 ns at a time-mark commit, an old-tag single at the
       flagged mark and new-tag singles every 0.17 ns for 8 ns under ALL,
       about 47 to 64 singles lie in the old window. Each keeps its ring
       slot until that window closes, so the ring and the partner buffer
       fill and the prompt match stops. Under DISCARD and BEST the candidate
       queue waits as well, because a record was decided only once the
       proven time passed its key plus the widest W.
     - medium
     - The specification makes a prompt window full after 8 later singles
       (no partner, counted once as WINDOW_FULL) and a delayed window full
       at 8 live singles (left out, closed and counted as DELAY_FULL). A
       record is decided once the slots that its verdict reads are final,
       so a slot waits for at most about 9 later singles.
     - coinc_narrow_w, coinc_narrow_w_ready_half, coinc_narrow_w_discard,
       coinc_narrow_w_best, coinc_narrow_w_delayed, top_narrow_w

Faults of the review cases
--------------------------

Each fault below is a deliberate test bug: the fault that its finding
describes, written as one changed line in ``dv/mutants/review_faults.tsv`` and
applied by ``dv/mutants/review_faults.sh`` to a copy of ``rtl/`` under
``build/review_faults/``, never to ``rtl/``. The test of the case then runs on
the copy. A failure on the copy counts only when the same test passes on the
RTL itself, which the script checks, and a wall-clock time-out counts as no
catch.

.. list-table::
   :header-rows: 1
   :widths: 8 40 24 28

   * - Id
     - Fault
     - Test
     - Result on the faulty copy
   * - CR-01
     - A ring slot is freed once its window closes, before the records that
       name it are decided.
     - coinc_cr01_slot_reuse
     - Fails: the output differs from the model.
   * - CR-02
     - The match waits until the enumeration has emptied the partner buffer
       and the candidate queue has room, as if no partner buffer lay between
       them.
     - coinc_cr02_queue_deadlock
     - Fails: the input stops for 4,000 clocks with the output ready, with 22
       of 1,616 items taken and no item out.
   * - CR-03
     - The decision takes a record at the head of the queue without the final
       bit of its opener's slot.
     - coinc_cr03_final_state
     - Fails, but only on the assertion in ``pcp_coinc_decide`` that a
       decided record reads final state. The checks of the testbench pass,
       because an early decision reads a delayed multiplicity of 0 and drops
       (a, c), which the model also drops when c' lies in the window.
   * - CR-04
     - The delayed match takes one single a clock, as one access a clock to
       the delay line would allow.
     - coinc_cr04_delay_rate
     - Fails on the input rate, 0.99 singles a clock against 1.4975.
   * - CR-05
     - Each tag counts its own 64 credits: an opener takes one while its own
       line holds fewer than 64 windows.
     - coinc_cr05_shared_credits
     - Fails: DELAY_FULL is 2 against 18, and the delayeds differ. The
       admission's assertion that an opener takes a credit from the pool or
       from those held back to its place fails as well.
   * - DM-01
     - A live single that waits is not sent on as a probe, so the windows
       that it has passed are never compared with it nor closed.
     - coinc_dm01_eleven_openers
     - Fails: the three delayed pairs of the last single never leave the
       unit, and the output has 19 of 22 items. Every item is still taken
       within 200 clocks, so the output check catches the fault and the
       watchdog does not. coinc_dm01_sixteen_openers fails the same way with
       29 of 32 items, and coinc_dm01_nine_openers misses the fault because
       its nine windows all fit in the 10 slots of a list.
   * - DM-02
     - A credit given back may be taken again two places after the single
       that closed its window.
     - coinc_dm02_delay_places
     - Fails: DELAY_FULL is 61 against 65, and 17 delayeds are missing.
   * - DM-03
     - The horizon enters beside the last single, in the lane after it, and
       the resolve stage closes the windows that it passed before the last
       single is applied.
     - coinc_dm03_burst_close
     - Fails: three delayed pairs of the last single never leave the unit.
   * - DM-04
     - A prompt window never counts the later singles that take it, so it
       never becomes full.
     - coinc_narrow_w
     - Fails: the input stops for 20,000 clocks with 51 of 61 items taken,
       and the pairing check finds pairs of singles that are not partners.
