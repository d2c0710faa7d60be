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

Memory wrappers
---------------

Arrays sit behind two wrappers in ``rtl/common``. ``pcp_ram_1p`` has one
port. With i_en high at a rising edge it writes the bits set in i_wmask when
i_we is high, and otherwise registers the word at i_addr on o_rdata, which
holds until the next read. Above 4,096 bits synthesis maps it onto the IHP
SRAM macros. ``pcp_ram_2p`` has a write and a read port. A write at the
rising edge with i_we writes the bits set in i_wmask. A read with i_re is
registered at the edge, and o_rdata holds while i_re is low. A read of the
address written at the same edge returns the old word. It has no macro
mapping, so synthesis refuses it above 4,096 bits, and no unit of the present
design instantiates it.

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

The ingress declares a sector stale only when its horizon output has held for
8 clocks (``still_r``), besides the silence of STALE_TIMEOUT and an empty
pipeline. A beat held in stage 4 by a full sorter moves the horizon when it
leaves, and the wait lets that horizon pass the merge's six clocks (leaf,
four node levels and ``lead_r``) into the rejoin time before the merge stops
waiting on the sector.

The merge keeps one pending marker per sector in ``pcp_merge_markers``. It
returns ``o_marker_busy`` for each sector, high from the clock in which
``i_stale`` rises or ``i_rejoin`` pulses until the marker has been loaded into
the output lanes. While it is high the ingress makes no stale declaration, and
a stale sector holds TREADY low instead of rejoining, so a sector never has a
second marker in the merge. The busy bit includes the event's own first clock
because the pending bit is set a clock later. A stalled merge output therefore
backpressures a rejoining sector for as long as the stall lasts, and a silent
sector whose recovery marker is still pending keeps holding back the frontier
until that marker leaves.

.. table:: Registers of pcp_merge_markers

   ===================== ===============================================================
   Register              Contents
   ===================== ===============================================================
   ``pend_r``            A marker of the sector is pending
   ``recover_r``         The pending marker is a recovery marker
   ``stamp_r``           Frontier of the declaration clock, or the rejoin time
   ``ahead_r``           For sectors i < j, bit [i][j] is set when the marker of i was
                         placed before that of j
   ===================== ===============================================================

Markers leave in the order in which they were placed, and markers placed in
the same clock leave in sector order. The oldest pending marker is the one
that no other pending marker is ahead of, which takes one AND term per sector
on registers. The output stage is filled in this order of priority: a due time
mark alone, the oldest marker in lane 0, then singles. A waiting marker holds
back every single, so a single loaded into the output lanes after a marker was
placed always follows that marker. Singles loaded in the clock of the placement,
and items already held in the output lanes by backpressure, go ahead of it. A
loss report takes lane 1 beside a marker or a single, or lane 0 alone, so the
reports after a time mark still leave one a clock. A sector can place at most
a stale and a recovery marker within STALE_TIMEOUT clocks, so a run of marker
clocks that holds back the singles lasts at most 2 N_SECTORS clocks without
backpressure, and the output is valid in each of them.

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
a sequence number (``seq_t``, 8 bits), whose low bits name its slot in the
ring of per-single slots. Tokens carry the sequence number of the next single,
which fixes their place among the coincidences.

.. table:: Parameters of pcp_coinc

   ============== ======= ==============================================================
   Parameter      Default Meaning
   ============== ======= ==============================================================
   SLOT_DEPTH     32      Per-single slots in the ring, a power of two from 4 to 64
   LINE_SLOTS     80      Delay-line slots, DELAY_CREDITS + 2 to 128
   DELAY_CREDITS  64      Open delayed windows of both tags together, 3 to 126
   BUFFER_DEPTH   32      Entries of the partner buffer, a power of two of at least 4
   QUEUE_DEPTH    32      Records of the candidate queue, a power of two of at least 8
   HOLD_DEPTH     64      Items of the epoch hold, a power of two of at least 4
   ============== ======= ==============================================================

Only DELAY_CREDITS and HOLD_DEPTH change the behaviour at the ports. The
other sizes change when the input waits, and a size below the default can
make the unit wait for good where the default would not. A ring of 8 slots
or fewer does so once 7 prompt windows are open while an item waits at the
input, because the input then waits for a slot that only a later single can
free. The interface fixes DELAY_CREDITS and HOLD_DEPTH at their defaults.

.. table:: Stages of pcp_coinc

   ================ ================= =========================================================
   Stage            Module            Work in one clock
   ================ ================= =========================================================
   Input            pcp_coinc_prompt  Takes up to two items into the input queue
   Prompt compare   pcp_coinc_prompt  Compares the two oldest items with the list of up to 8
                                      open prompt windows as the next update leaves it and
                                      with each other, leaves full windows out, drops a
                                      single with 8 or more earlier partners, and finds the
                                      best earlier partner of each lane and the update of
                                      every window
   Prompt match     pcp_coinc_prompt  Updates the multiplicity, best partner and taken count
                                      of every open window, appends the kept singles, closes
                                      the windows that the later single has passed or found
                                      full and packs the list
   Ring write       pcp_coinc_prompt  Writes the final state of the closed windows into the
                                      ring
   Delayed          pcp_coinc_delay   Moves up to two items on from registered state, opens
   admission        _admit            the window of each live single while a credit is left,
                                      and loads windows from the lines into free slots
   Delayed compare  pcp_coinc_delay   Compares the lanes with every open delayed window of
                    _compare          both tags
   Delayed resolve  pcp_coinc_delay   Updates every window that keeps a single, closes the
                    _resolve          windows passed, full or past the eighth, and gives
                                      their credits back
   Delayed rank     pcp_coinc_delay   Puts the windows kept by each single in opener order
                    _rank             with their pass bits and energy sums, and gives each
                                      time mark the WINDOW_FULL and DELAY_FULL counts before it
   Delayed output   pcp_coinc_delay   Picks the best passing opener of each single while its
                    _best             entry is written into the partner buffer
   Partner buffer   pcp_coinc_enum    Holds each arrival with its partner masks and partner
                                      identities, and each token, in order
   Enumeration      pcp_coinc_enum    Expands the two oldest buffer entries into up to two
                                      records a clock, reads the partner data from the ring
                                      and from each bank of delay-line slots in the next
                                      clock, and picks the bank in the clock after
   Decision         pcp_coinc_decide  Takes up to two records from the head of the candidate
                                      queue once the slots that their verdicts read are
                                      final, and in the next clock reads the narrow state of
                                      their singles and gives the verdicts
   Epoch order      pcp_coinc_order   Routes items of the new epoch into the hold around a
                                      flagged time mark and counts the items that leave
   ================ ================= =========================================================

Prompt match
~~~~~~~~~~~~

The open list keeps its entries in merge order, each with the running
multiplicity (saturated at 3), the best passing partner of its single, with
the energy sum, and the number of later singles that have taken the window
(0 to 8). The input queue, the compare stage and the list update move
together whenever the ring has room and the hand-over queue holds at most two
items. Both tests read registers only, so nothing that the match decides feeds
back into the read of the input queue.

The compare stage tests its two lanes against the list as the update of the
same clock will leave it. That list holds the open windows and the kept
singles of the lanes in the update stage. Lane 1 is tested against lane 0 as
well. A window that the update removes in that clock has been passed, so it
cannot contain a later single, or found full, so it takes none. Each result
is registered at the
list position that its window takes after the update, so the update reads
flops only. For each position these are the partner and pass bits of both
lanes, whether the later single has passed the window, and the window's
update, which is the number of partners added and the better of the two lanes
as its best partner. The field-of-view bits of a lane against every sector of
both tags are read from the masks when the item enters the stage.

Each window keeps the low 11 bits of its end (t + W) and the carry into the
high 37 bits. A window test compares the low bits of the later time with those
of the end, and the high bits only for equality, with the high part of the
later time and with that part less one, which is computed when the item enters
the stage. The test holds only for a later single at or after the window
start, and a window counts as passed when the later single is not in it. Both
rest on the merge stream being in time order.

A window is full once 8 later singles have taken it. Whether a list window is
full, or has one place left, is read from its taken count and the update of
the list stage, which are both registers, so it is known before the window
compares end. A lane inside a full window does not take it, and it is not
counted among the lane's earlier partners for the WINDOW_FULL drop. The first
single inside a full window, kept or dropped, counts it once as WINDOW_FULL
and closes it in the next list update, so its final state reaches the ring
with that single. Lane 0 can take the last place of a window that lane 1 also
lies in, so the counts of lane 1 are formed both for a kept and for a dropped
lane 0 and picked by the keep of lane 0, as its partner count already was. A
window that the update closes in the same clock is not counted again. Each
lane carries its WINDOW_FULL count, its own drop and the full windows it
closed, to the delayed rank stage, where the time marks take it.

The best earlier partner of a lane is chosen among up to 11 candidates in a
single step. The energy of the lane is part of every sum, so the order of the
sums is the order of the candidate energies. Those are compared pairwise once
for both lanes. On a tie the earlier candidate wins.

The list update adds each window's update to its score and taken count,
appends the kept lanes and removes the windows that the later single has
passed or found full. A window may leave
from any position, and the list is packed again. When no single is in the
input queue or either stage, windows that the merge horizon has passed leave
instead. The horizon is compared in two clocks, so it closes windows only
after two clocks in which the list has not moved. A closed window's
multiplicity and best partner are registered and written into the single's
slot with its final bit in the next clock, so the decision never reads a state
that can still change. The open tags that the epoch order reads include the
windows whose final state has not yet reached the ring.

Besides the input queue and the list, the prompt match holds the registers
below.

.. table:: Stage registers of pcp_coinc_prompt

   ================================ =====
   Registers                        Bits
   ================================ =====
   Compare stage                    406
   List update stage                591
   Horizon compare                  194
   Ring write and sequence count    348
   ================================ =====

Delayed match
~~~~~~~~~~~~~

The delayed match has three stages, each a module with its own output
registers: the admission (``pcp_coinc_delay_admit``), the compare
(``pcp_coinc_delay_compare``) and the resolve stage
(``pcp_coinc_delay_resolve``). The rank (``pcp_coinc_delay_rank``) and the
output (``pcp_coinc_delay_best``) follow them. The three stages move together
and wait only while the rank stage cannot take the result of the resolve
stage. No compare result changes a list, a credit count or the number of
lanes that move in the clock in which it is formed.

.. table:: Stages of the delayed match

   ========== ========================= ===================================================
   Stage      Module                    Work in one clock
   ========== ========================= ===================================================
   Admission  pcp_coinc_delay_admit     Decides from registers how many lanes move, takes
                                        credits and delay-line slots for the openers and
                                        writes them into their tags' lines
   Compare    pcp_coinc_delay_compare   Registers the covered and passed bits and the
                                        energy sums of the admitted lanes against every
                                        window slot of both lists, and loads windows from
                                        the line heads into free slots
   Resolve    pcp_coinc_delay_resolve   Leaves out full windows, ranks by OPEN_MAX while
                                        both tags have windows, updates each window in
                                        place, closes passed windows and sends their final
                                        state to the delay-line slots
   ========== ========================= ===================================================

The lines are kept apart by tag because the openers of the two tags
interleave in the merge stream around a commit and their delays differ, so
their starts are not in one order. Either tag can hold every credit, so each
line is as deep as DELAY_CREDITS.

Admission
^^^^^^^^^

A live single waits while the oldest window of either tag that is still in
its line, after the loads and closes of the clock, has started at or before
it, so the lists hold every window that contains it when it is compared.
Lane 1 also waits while both tags have windows open or in their lines, while
lane 0 opens a window that lane 1 reaches, and for a second free delay-line
slot. Both tags have windows for about D + W after a commit. Every single
passes the admission as a lane, dropped or not, and so do the tokens.

A window still in its line that the single in lane 0 has passed cannot
contain a later single, so the admission closes it without a slot, at most
two of each tag a clock, and its credit is given back by that single. The
heads after them are loaded while slots are free. The horizon closes line
heads the same way when no item waits in front of the stage and the last
admitted single did not move in the clock before.

A live single that waits is sent through the compare and resolve stages as a
probe, which closes the windows that it has passed once the lanes ahead of it
have resolved and gives their credits back at its own place. Without it a
list full of windows that only the waiting single passes would stop the
admission for good.

The hand-over queue adds 58 bits to each entry as it writes it: the low 20
bits of the window's start t + D and end t + D + W, the distance from the live
single before it (17 bits, saturated) and whether the single lies at or after
the start of that single's window. The last admitted live single is the base.
Every window in a line starts after it and at most DELAY_MAX after it, so a
single less than 2^17 LSBs after the base is placed against a line head by
the low 20 bits, split at bit 18, and a single further away has passed every
head.

Credits
^^^^^^^

Both tags share DELAY_CREDITS credits. Each credit is held by a window in a
slot or a line, by the pool, by a count held back to the place from which it
may be taken again, by the count of windows that the horizon closed, which
the next live single gives back, or on its way from a full epoch hold to the
pool.

.. table:: Credit registers of pcp_coinc_delay_admit

   ============ ====== ==========================================================
   Register     Bits   Holds
   ============ ====== ==========================================================
   pool_r       8      Credits that any opener may take
   held_r       8 x 8  Credits given back, by the place modulo 8 from which they
                       may be taken
   place_r      3      Place of lane 0, modulo 8
   ============ ====== ==========================================================

Every single counts as a place, live or dropped, and tokens do not. A credit
given back by the single at place p joins the held count of place
p + RETURN_PLACES, and that count joins the pool once the admission has moved
past that place. Lane 0 opens its window while the pool or the held count of
its own place is not zero. Lane 1 opens while those and the held count of its
own place add up to more than lane 0 took, which is found from flags of the
terms without adding them. The resolve stage gives back the credits of the
windows that each lane closed two clocks after the lane moved, in two parts
(the windows it closed, and those closed in the lines or by the horizon that
it gives back), and they wait a clock in registers (2 x 19 bits) where they
already count for the place they are held to, so the single six places later, which moves in the next
clock at the earliest, finds them. The sums for each number of places moved
are formed from registers, and the lanes only select among them. A full epoch
hold counts the windows that it closed over two clocks and then returns their
credits to the pool and reports them as HOLD_CLOSED.

Compare and resolve
^^^^^^^^^^^^^^^^^^^

Each window is kept as its start and end, split at bit 20. Nothing in a list
starts more than 2^20 LSBs after a lane, so a compare takes an equality of
the high parts and a tree compare of the low ones, and no subtraction.

Within one tag a live single lies in at most OPEN_MAX windows, because the
prompt match lets no more than OPEN_MAX openers of one epoch into one span of
W. The resolve stage therefore ranks only lane 0, which is the only lane that
moves while both tags have windows. It first leaves out the windows that
already hold OPEN_MAX live singles, and of the rest it keeps the OPEN_MAX
that start earliest, by the recorded order. Lane 1 finds a window full when
lane 0 has just made it so. Each window left out is closed and counted as
DELAY_FULL by that single. Multiplicity (saturated at 3), live count and best
partner are read and written only here, so no bypass is needed.

The horizon travels through the three stages as a lane of its own behind the
last single and closes the windows that it has passed in the resolve stage.
Their credits are given back by the next live single. The horizon is compared
a clock after it arrives, against the base of that clock.

.. table:: Window registers of pcp_coinc_delay_resolve, per slot

   ============= ==== ======================================================
   Field         Bits Holds
   ============= ==== ======================================================
   open_r        1    The slot holds a window
   count         4    Live singles paired with the window
   mult          2    Delayed multiplicity, saturated at 3
   best_valid    1    A passing live single was seen
   best_sum      13   Energy sum of the best partner
   best          8    Sequence number of the best partner
   ============= ==== ======================================================

Besides the lines, the window slots and the delay-line slots, the delayed
match holds the registers below.

.. table:: Stage registers of the delayed match

   ============================================== ===== ==========================
   Registers                                      Bits  Module
   ============================================== ===== ==========================
   Admission to compare, two lanes and the group  669   pcp_coinc_delay_admit
   Credits, place, sequence number, base,         308   pcp_coinc_delay_admit
   horizon and closes in the lines
   Compare to resolve, lanes, compare results     1,309 pcp_coinc_delay_compare
   and energy sums
   Start order of the loads of the last clock     86    pcp_coinc_delay_compare
   Resolve to rank                                1,265 pcp_coinc_delay_resolve
   Closes, final state and hold counts            442   pcp_coinc_delay_resolve
   Allocations on their way into the slots        74    pcp_coinc_delay_slots
   ============================================== ===== ==========================

Delay-line slots
^^^^^^^^^^^^^^^^

An opener takes a delay-line slot, which holds its crystal, the low 13 bits
of its start time, its delayed multiplicity and best live partner, and a
final bit set when the window closes. The final state reaches the slot one
clock after the close. The slots offer two free slot numbers to the admission
from registers. The next offer is searched in the registered busy mask with
the offered slots and those taken in the clock before masked out, and the
clock's allocations only pick which offers are kept, so no search waits on
the admission. An allocation is written into its slot a clock after it is
made.

Closes and the later stages
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A full epoch hold takes a clock of its own, in which no lane moves and no
window of the old tag is loaded. The resolve stage closes every open window
of the old tag in that clock, after the updates of its own lanes, and the
old tag's line is emptied. The rank stage puts the kept windows of each
single in opener order, with their pass bits, energy sums and the delayed
multiplicity of the single, and hands each time mark its loss counts.
DELAY_FULL is counted in that stage. The output stage picks the best passing
opener as the entry is written into the partner buffer. The delayed
multiplicity and best opener of a live single are final once it leaves the
output stage, so they travel in its partner buffer entry. ``o_next`` and
``o_last_time`` move on with the entries written into the partner buffer, so
the time that the epoch order reads never runs ahead of it. While a single or
a probe is in the compare or resolve stage, the unit does not count as idle
for the horizon test of the epoch order.

Enumeration and decision
~~~~~~~~~~~~~~~~~~~~~~~~

A partner buffer entry holds a prompt mask over the 8 list positions and the
other lane, with the pass bits and each prompt partner named by its distance
back in sequence numbers, and the delayed windows in opener order with their
delay-line slots. The distance fits in 6 bits because a prompt partner still
holds its ring slot, so it lies less than SLOT_DEPTH singles back. An arrival
without partners is not written into the buffer, so it costs no clock of the
enumeration. A time mark takes the WINDOW_FULL and DELAY_FULL counts of the
singles before it, and the enumeration adds a loss report after the mark for
each cause whose count changed, HOLD_CLOSED included.

The enumeration picks up to two items a clock from the two oldest entries.
The first two items of an entry are found side by side from a count of the
items below each bit, and whether the second entry is reached follows from
the saturated item counts alone, so no pick waits on another. In the next
clock each picked prompt pair reads its opener's slot in the ring (crystal,
low 13 bits of the time, tag), and each delayed pair reads the slot at the
same offset in every bank of 32 delay-line slots. The clock after that
picks the bank and completes the record. A record carries its output item
(crystals, TOF, key and opener tag), its pass bit and the identities of both
singles. The candidate queue keeps room for the four records in these two
stages, so the enumeration picks only while at most QUEUE_DEPTH - 6 records
are queued.

A record at the head of the candidate queue is decided once the slots that
its verdict reads are final. For a prompt pair these are the ring slots of the
opener and of the anchor. For a delayed pair it is the delay-line slot of the
opener, because the delayed state of the live single is final when the single
leaves the delayed match and travels in its record. The final bits are read
from the slot registers at the queue head, one bit out of 32 for a ring slot
and one bit out of each bank of 32 delay-line slots, which is shallower than
the time compare that it replaces. A record that fails the mask, a record under
ALL and a token are decided at once. Up to two records are decided a clock, in
order.

A record is never decided later than a test of its key against the time of
the last single would allow, because the first single past the key plus the
widest W has passed the windows of both of its singles. The full rules also
bound the wait in singles. A dropped single takes no window, and every other
single inside a window takes it until it is full, so a prompt window is
closed at the latest by the ninth later single that is not dropped. A delayed
window is closed at the latest by the ninth live single inside it. A record
therefore waits for at most 9 singles after its anchor to pass the prompt
match (8 within one epoch, where the first single past the window closes it),
and a delayed record for at most 9 live singles to pass the delayed match.

The decision registers the two records that it takes, with the ring slots of
their singles and the delay-line slot of a delayed opener, and reads the
narrow state (saturated multiplicity, best partner) from the slots in the next
clock, where the verdicts are formed. The ring is read in one step and the
delay-line slots by bank. Because the slots are flops and the read follows the
registered slot numbers, the state read includes every write made in the
clock of the decision, which is what a registered read with a bypass of
same-clock writes gives, and the match stages need no write port towards the
decision. A final slot is not written again while a record names it, and a
slot is not freed while a record in the decision stages names it, so the
state stays valid while the output holds the verdicts. An assertion checks, in
every clock in which a record that needs state waits for its verdict, that
the state read for both singles is final. Both stages hold while the epoch
order takes no items.

A ring slot is freed once its window has closed and every anchor up to the
last single that was matched while it was open has been decided. A delay-line
slot is freed the same way, from the single that follows its close at the
delayed match. No slot is reused while a record in the queue or in the
decision stages names it.

These rules bound the ring. Let x be the anchor of the record at the head of
the queue. Every slot that is not yet freed belongs to a single s whose window
was still open when x or a later single was matched. The singles in between
took the window of s, so s lies at most 9 slots before x, and the record of x
waits for at most 9 singles after x. Dropped singles take no slot. The ring
therefore holds about 20 slots that the head record waits on in the densest
legal stream (an old single with W = 8 ns followed by new singles every
0.17 ns with W = 1 ns), against 30 that the input may fill, so the match never
stops for good. The partner buffer holds the arrivals between the delayed
match and the enumeration, where a single without partners and a dropped
single take no entry. The record at the head waits for at most 9 live singles
beyond its anchor, so the 30 entries that the match may fill hold them with
about 20 tokens among them, and the candidate queue takes the tokens and
records that the enumeration has already expanded.

The old epoch is complete when a single after the flagged mark plus the
offset range has passed the delayed match (or the horizon has passed it while
the unit is empty), no window of the old tag is open, and every single taken
up to then has been decided. A prompt window counts as open until its final
state has reached the ring, which an assertion in ``pcp_coinc`` checks.

Besides their arrays, the later stages hold the registers below.

.. table:: Stage registers of the enumeration, decision and epoch order

   ================================================ =====
   Registers                                        Bits
   ================================================ =====
   Enumeration, entry state and loss report count   82
   Enumeration, picked items                        472
   Enumeration, ring and bank read                  466
   Decision, decided records                        262
   Decision, verdicts                               212
   Epoch order, state, flagged mark and counters    248
   ================================================ =====

.. table:: Storage of pcp_coinc, all in flops

   ======================= ================= ================== ==================
   Array                   Module            Entries x bits     Bits
   ======================= ================= ================== ==================
   Input queue             pcp_coinc_prompt  8 x 121            968
   Open prompt windows     pcp_coinc_prompt  8 x 113            904
   Hand-over queue         pcp_coinc         4 x 283            1,132
   Ring, single data       pcp_coinc_ring    32 x 29            928
   Ring, narrow state      pcp_coinc_ring    32 x 20            640
   Delay-line heads        pcp_coinc_delay   2 x 3 x 71         426
   Delay-line queues       pcp_coinc_delay   2 x 64 x 71        9,088
   Open delayed windows    pcp_coinc_delay   2 x 10 x 127       2,540
                           _compare
   Window order            pcp_coinc_delay   2 x 2 x 10 x 10    400
                           _compare
   Window state            pcp_coinc_delay   2 x 10 x 28        560
                           _resolve
   Matched windows         pcp_coinc_delay   2 x 10 x 31        620
                           _resolve
   Ranked energy sums      pcp_coinc_delay   2 x 8 x 13         208
   Delay-line slots        pcp_coinc_delay   80 x 50            4,000
   Partner buffer          pcp_coinc_enum    32 x 230           7,360
   Candidate queue         pcp_coinc_decide  32 x 130           4,160
   Epoch hold              pcp_coinc_order   64 x 96            6,144
   Output queue            pcp_coinc_order   8 x 96             768
   ======================= ================= ================== ==================

The arrays add up to 40,846 bits, against about 20,000 in the plan. The
two-lane queues (``pcp_coinc_fifo2``) put even and odd entries in two banks
and cut the entry into slices, so no array passes 4,096 bits and no queue
read selects among more than 32 entries. The delay-line slots are kept as
separate arrays of one field each, every one under 4,096 bits, and the
enumeration and the decision read them in banks of 32. The input, hand-over
and output queues, the delay-line heads, the window order, the matched
windows and the ranked energy sums are not in the plan. The queues let each
stage take its ready from a registered count, the heads keep the queue's read
out of the admission, the window order lets the resolve stage rank without a
compare of starts, and the matched windows and ranked sums hold each delayed
stage's result for the next. An open delayed window keeps its start and end
whole (48 bits each), so that the compare needs no subtraction.

Beyond the plan, the bits go to the partner buffer and the candidate queue,
which hold the complete arrival and the complete record that the plan
describes, and to the epoch hold and the output queue, which keep each item
as the unit gives it out, a coincidence as its kind, tag, key, crystals and
TOF and a token as its kind, tag, time, flag, sector, code and value in the
same 96 bits. The key of a held coincidence can lie any distance after the
flagged mark, so it is kept whole.

The unit has no parameter of the build, so the 4-sector and the 16-sector
builds contain the same coincidence unit.

.. table:: Measured figures of pcp_coinc

   ============================== ============================================ ==========================================
   Figure                         Value                                        Measured by
   ============================== ============================================ ==========================================
   Cells, registers, area         359,800 cells, 48,394 registers,             ``make synth-units`` (pcp_coinc, small)
                                  5,567,227 um2
   Worst setup slack, slow corner +3.02 ns, no failing endpoint of 48,832,     as above
                                  46 cells deep, from the enumeration's
                                  reported flags to its record read
   Output rate, W = 8 ns, every   1.968 items a clock over the busy clocks,    ``make test-one T=coinc_rate``
   pair passing                   1.360 singles a clock in over the whole run
   Output rate, uniform randoms   1.988 items a clock over the busy clocks     ``make test-one T=coinc_cr_rate_8ns``
   at 96 Mcps, W = 8 ns
   Input rate, W = 1 ns           1.584 singles a clock                        ``make test-one T=coinc_rate_input``
   Input rate, 96 Mcps offered    1.500 singles a clock                        ``make test-one T=coinc_cr04_delay_rate``
   as 2, 1, 2, 1 a clock,
   D = 256 ns
   Same at D = 32 ns              1.500 singles a clock                        ``make test-one
                                                                               T=coinc_cr04_delay_rate_32ns``
   ============================== ============================================ ==========================================

The unit meets the clock alone and inside both builds (syn/README.rst).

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
   i_record_count        in    logic [3:0]                     Records in the tagger's queues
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
   o_record_count        out   logic [3:0]                       Records in both queues, to the classifier
   i_tm_pending          in    logic                             A time-mark commit knows its T
   i_tm_commit_time      in    time_t                            T, valid with ``i_tm_pending``
   o_items               out   item_t [LANES]
   o_valid               out   logic [1:0]
   i_ready               in    logic
   o_counts              out   logic [10:0][31:0]                Beat counters, register order
   o_gate_counts         out   logic [MAX_GATES-1:0][3:0][31:0]
   ===================== ===== ================================= ==================================

The tagger emits the EPOCH item of the time-mark class after every flagged
time mark, and the EPOCH item of the R-wave class where the classifier's event
carries the commit. R-wave, missed-beat and lead-off records wait in one queue
and are placed in the order in which they arrive. A commit that applies at a
time mark because no beat is open waits in a second queue, which holds only
the mark time. Its EPOCH item follows that mark and the mark's own EPOCH item,
ahead of the loss report of dropped records, whatever records are queued
before it. A missed close is keyed at ``X_n + MISSED_LIMIT * 2^16`` but
decided at ``t_Rn + (MISSED_LIMIT + DETECT_LATENCY) * 2^16``, so when
GATE_DELAY exceeds DETECT_LATENCY a commit requested just after the decision
can apply at a mark that comes before the close. A commit record whose mark
has already passed the order stage is placed at once.

The two queues share 8 entries. The last entry is kept for a record that
carries a commit, and the classifier applies a commit only when the count of
both queues, plus its own record still in flight, leaves room for it. A
record with a commit is therefore never dropped, and the formatter's epoch
number stays equal to the count of applied commits.

The beat records wait in a queue of 8 registers that shifts towards its head,
so that the locate stage can read every entry. A push writes behind the tail
and a pop shifts every entry by one. Each entry holds the ``beat_event_t``, a
5-bit region serial given at the push, and a late bit. Commits that apply at a
mark wait in a ``pcp_fifo`` of their own.

The order stage moves the record at the head of the queue ahead of an item
that is a coincidence keyed at or after its start or a time mark whose bound
lies after it. The bound of a flagged mark, 2048 LSBs before its time, is
formed at the input queue's output with a prefix-tree borrow. Formed at the
queue's input it lay on a path from the coincidence unit's output queue and
missed the clock in both builds. A commit that applies at a mark is late only
past a mark at or after its time, so that it always follows its own mark.
Stale and recovery markers and loss reports neither move a record nor make one
late.

Hold at a flagged mark
~~~~~~~~~~~~~~~~~~~~~~

The tagger arms a hold with a commit time T and its bound ``T - 2048`` two
clocks after ``i_tm_pending`` shows a T that lies after the last flagged mark
taken by the order stage. Both inputs are registered on entry, so that the
compare does not follow the input budget. A queued record that starts after the bound is held. Starts never
decrease, so the held records are the tail of the queue. A held head is
neither due nor late, and no item moves it. The hold ends when the order stage
takes a flagged time mark, which must be the mark at T. A commit time that is
still pending when its mark has passed does not arm the hold again, because
it does not lie after the last flagged mark. The coincidence unit retires a
commit when it releases the flagged mark, which can be long before the mark
reaches the order stage when the output stalls, so a second commit could
otherwise send its own flagged mark before the first hold ends. The tagger
therefore holds ``o_ready`` low while a flagged mark waits in its input
queue (a registered bit set when a pair with a flagged mark enters and
cleared when the order stage takes it). The next flagged mark leaves the
coincidence unit, and its commit ends, only after this one has been taken, so
one hold is enough, and the assertion ``a_hold_mark`` checks that every
flagged mark passes under a hold for its own time. The hold for
the next commit time can be taken in the clock after the flagged mark passes,
while the mark's epoch marker is inserted, so no record is placed between two
holds.

.. table:: Placement state of pcp_gate_tagger

   ========================== =====================================================
   Register                   Content
   ========================== =====================================================
   ``hold_valid_r``           A hold is armed
   ``hold_time_r``            T of the hold
   ``hold_bound_r``           ``T - 2048``, from the prefix tree of the mark bound
   ``passed_time_r``          Time of the last flagged mark taken, with a valid bit
   ``coinc_max_r``            Largest coincidence key taken since the last flagged
                              mark, with a valid bit cleared by that mark
   ``taken_max_r``            Largest coincidence key taken since reset, taken
                              from ``coinc_max_r`` a clock later
   ``located_max_r``          Largest coincidence key located since reset
   ``mark_max_r``             Largest mark time taken
   ``bound_max_r``            Largest mark bound taken
   ``owner_serial_r``         Serial of the region that owns the open counts, with
                              a valid bit
   ========================== =====================================================

A head that is not held is late when a coincidence key taken since the last
flagged mark lies at or after its start, or a mark bound lies after it, and it
is then inserted at once. A record also gets its late bit in the first clock
in which it is visible in the queue. A record held in that clock takes the bit
when a located key lies at or after its start, because the coincidences
located from then on see it. Any other record takes it when a key taken since
reset lies at or after its start, or a mark bound lies after it. The late flag
of the R-wave word and LATE_RWAVE take either, and a head with only its late
bit set is placed by the due rule.

Regions
~~~~~~~

Each record opens a region, the keys from its start up to the start of the
next record. An R-wave opens a beat, and a missed or lead-off close opens a gap
with no beat. The tagger keeps the last 9 placed regions in registers, newest
first, each with its start, beat number, reciprocal, gate count and serial,
and every region but the newest with the verdict that closed it. While a hold
is armed, the held queue entries are regions as well, newer than every placed
region, and each but the last is closed with the verdict of the entry behind
it.

A coincidence takes the newest region that starts at or before its key. The
key is compared with every start in parallel (the starts are registered), and
one priority pick selects among 18 candidates: the held entries from the tail,
the region that a record in lane 0 opens (for lane 1 only), and the 9 placed
regions. A key before every start gets the no-beat code. A record whose start
equals the newest placed start replaces that region instead of pushing it
down, because it holds no key, so beats that start at one time take one entry.

A record that starts after ``T - 2048`` is placed ahead of the flagged mark at
T only when the order stage places it before the hold is armed. Only then can a
new-epoch coincidence behind the mark be keyed before the newest placed start.
The 9 regions hold the beat of every such coincidence unless more than eight
regions start between ``T - 2048`` and its key. The assertion
``a_region_kept`` fails in simulation on a coincidence keyed at or after the
first start and before every region kept.

Gate counts
~~~~~~~~~~~

The tagger's per-gate counts are kept in ``pcp_gate_counts``, fed by
registered events, so every count reaches its register one clock after the
coincidence passes. A region is closed as soon as a newer record is visible:
the newest placed region while the queue holds a record, with the verdict of
the queue head, and a held entry while an entry follows it. A coincidence in a
closed region goes straight into the totals of that region's verdict. Only the
newest visible region can be open, and a coincidence in it counts in the open
counts.

The locate stage keeps the serial of the region that owns the open counts. A
coincidence that counts open in another region carries a flush of the owner's
counts, with the verdict of the record that follows the owner, and becomes the
owner. A placed record flushes the open counts only when it closes the owner.
A flush in a lane takes effect after the counts of the lanes before it and
before the lane's own count, and at most one flush happens in a clock. The
owner's verdict is found by its serial among the placed and queued regions,
newest first, because a region that the history has dropped can carry a
serial again. Whether a coincidence counts open is decided from the open
region alone, with one compare of its start, so the owner does not wait for
the priority pick.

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

The units that divide (the clock fit's intercept stage, the peak refinement
and the classifier) each use an instance of the common sequential divider
``pcp_divider``. It takes one quotient bit per clock in non-restoring form,
so a step is one adder of the divisor width plus two bits with no select
after it, and a last clock corrects a negative remainder. A divide of an N-bit
numerator takes N + 1 clocks from start to done. Two parameters shorten or
split the work. With QUOTIENT_W below N, the numerator bits above QUOTIENT_W
are loaded as the first partial remainder and only QUOTIENT_W steps are run.
The caller must keep those bits below the divisor, which must not be zero.
With SPLIT_STEP set, the carry-select block sums of a step are registered in
its first clock and selected in its second, and the correction takes the same
adder over two clocks. A divide then takes QUOTIENT_W + 1 steps of one or two
clocks. The clock fit's slope has a divider of
its own, described with the clock fit.

R-wave filter and detector
~~~~~~~~~~~~~~~~~~~~~~~~~~

``pcp_rwave_filter`` works on one sample at a time. A sample at a rail, judged
with LEADOFF_LEVEL of the active settings, is replaced at the input by the
last sample off the rails, which a register holds. It ranks the nine values of
the median window in one clock and takes the median in the next, then runs the
anti-alias filter and, on every fourth sample, the band-pass filter on one
multiplier. Both filters are symmetric, so taps k and N-1-k are added before
they are multiplied, which leaves 17 anti-alias and 30 band-pass steps. A step
passes eight registers:

.. table:: Filter multiply-accumulate pipeline

   ========== ================================================================
   Register   Content
   ========== ================================================================
   Taps       The two taps and the coefficient, selected by the step count
   Operand    The 25-bit tap sum, and the coefficient as two signed 9-bit
              digits (the high digit adds the sign bit of the low one)
   Quarters   Each digit times the low 12 and the high 13 bits of the tap sum
   Parts      The two 25x9 partial products, each the sum of its two quarters
   Join       Bits 23 to 0 of their 43-bit sum and its carry, and the upper
              bits of both partial products
   Product    The 43-bit sum, its upper bits added with the carry
   Low half   Bits 23 to 0 of the 48-bit sum and their carry
   High half  Bits 47 to 24, with the carry of the step before
   ========== ================================================================

The low half starts each filter at 2^16, so the rounding needs no add and the
output is the saturated sum shifted right by 17. The anti-alias output is
registered and the first hum sum is formed in the next clock. In the clock
after, the difference for the second hum sum is formed together with the low
half of that sum, and the high half takes the carry in the clock after that.
In ``make test-one T=rwave_ncc_basic``, which prints them, a sample with a
band value takes 73 clocks from input to record and the others 34. The delay lines are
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
   ``pcp_rwave_metric``  Threshold, strong-metric and candidate comparisons on 24-bit
                         mantissas with exponents, six products on one multiplier in 6
                         clocks each, 39 clocks in all
   ``pcp_rwave_refine``  History of the hum sums in ``pcp_ram_1p`` (512 x 64, one write and
                         one read per sample, two more reads per band record for the
                         baseline points), the 11-entry window and its copy taken at
                         each band record, the parabola divider (9 quotient bits, a
                         38-bit divisor, steps of two clocks) and the lag-times-period
                         product as six 19x8 products, one a clock
   ``pcp_divider``       The declared peak's metric (41 by 24 bits)
   ===================== ===================================================================

The multipliers of the correlation and the metric form a 24x24 product from
three 24x8 partial products (the top digit signed in the correlation). Each
partial product is formed as two 12x8 products in one clock and joined in
the next, and two partial products are added in the clock after that and the
third in the clock after.
The correlation then adds each product to its energy or cross sum in halves of
27 and 28 bits, the high half a clock after the low one, and subtracts the
square that leaves the window as its complement with a carry in.

The detector registers the settings it uses, and forms their products with
the state a clock later. Its wide sums are split in the same way: the
candidate's R time (the 48-bit stamp less the lag of 228 samples), the
refractory and guard comparisons, the blended energy reference and the
energy gate. These terms change only at band records, declarations and
reported R-waves, and settle within a few clocks, long before the next band
sample is judged. The lag of 228 periods is formed only while a band record
waits for its decision, from the period that the record wrote. The blended
energy reference is written three clocks after the declaration, once its sum
has settled.

A rail sample that finds the detector ready loads a drain count of 260
records, and band samples are judged while it runs even though the rail has
cleared the quiet count. The lead-off flag ends it, as it ends any other
judging.

The refinement reads the two baseline points of each band record in the two
clocks after its window entry, 14 and 398 entries behind the write address
(which has moved on by one), and forms their rise a clock later. The levels of
the held window are formed within seven clocks of each band record, while the
refinement is idle and long before a declaration can refer to that record.
Each entry is scaled by 384 in the clock after it is held, the rise times the
entry's index is registered, and the two are added in halves over two clocks.
Added in one clock, the 49-bit sum missed the clock in synthesis. The rise
times the index is formed in the same way, on the two halves of the rise, and
joined a clock later. The search and the parabola take the levels without
their low 12 bits, which keeps the divisor at 38 bits. The neighbours'
difference and sum, the curvature and the magnitude of the difference are
each added in halves over two clocks.

The vertex offset is limited to half a sample, and it reaches that limit
exactly when the magnitude of ``newer - older`` is at least the curvature.
One compare decides that case, which skips the divider. Otherwise the
quotient has at most 9 bits, and the divider starts with the magnitude as its
partial remainder and takes 9 steps of two clocks. The step of one clock
missed the clock inside pcp_top, and steps of two clocks over all 47 bits would
take the R-wave past 256 clocks after its declaring sample.

In ``make test-one T=rwave_ncc_basic`` a band record is judged at most 114
clocks after it arrives and an R-wave leaves at most 164 clocks after its band
record (237 clocks after the declaring sample entered the filter), so the
detector keeps up with a sample every 128 clocks. The window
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
DRAIN and STOP. The SPI engine (``pcp_ecg_spi``) sends one frame at a time
from a 24-bit shift register and a half-period counter loaded with SPI_DIV at
the frame start. The
timeline assigns indices. It holds one pending arrival, the next index and the
deadline in 48.16. An arrival is an overrun if a DATA frame is still busy in
the clock after the synchronizer shows it, and otherwise that clock requests
its DATA frame, so the frame start never waits for the timeline. In each clock
in which the deadline is ready, the timeline either gives the index to the
pending arrival or declares it missing once the delayed local time is past the
deadline. In the next clock it adds P to the deadline and one to the next
index. A line is registered at the input, and its update rebuilds the deadline
by adding P once per clock for each index between the line's index and the
next one (at most 15, by assertion). The timeline waits meanwhile, so no
arrival is judged against a stale deadline, and an arrival may take its index
after its frame has started. An arrival still pending when ENABLE is cleared
keeps its frame and takes its index, together with any missing indices before
it, while the deadlines of later indices stop at once.

The deadline is held in three parts of 32, 16 and 16 bits, and each part
takes the carry of the part below one clock later. The compares of the pending
arrival and of the delayed local time with the deadline are registered a clock
ahead, from the times of the next clock and the deadline with its carries
applied. The timeline waits for the step of the last decision, for those
carries and for one clock after a step or a new line, so no compare of the
48-bit times runs into an adder or into a decision. A decision therefore takes
four clocks, or five when a carry reaches the top part, far below the 128
clocks of a sample. The
distance from a new line's index to the next index, which sets the number of
steps, is formed in two 16-bit halves over the clock of the update and the
clock after it. The counters count from registered events, one clock after
the sample leaves or the lead goes off.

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
Each stage is a module of its own, and ``pcp_ecg_clockfit`` holds the input
queue and connects the stages in a row.

.. table:: Stages

   ========= ======================= ========================================== ========
   Stage     Module                  Work                                       Clocks
   ========= ======================= ========================================== ========
   Update    pcp_ecg_fit_window      Move the origin, unwrap and add the         68
                                     newest, remove the oldest (two 14-step
                                     products), write the slot
   Moments   pcp_ecg_fit_moments     N sum u^2, (sum u)^2, N sum u y, -sum u     124
                                     sum y and N y_n on one sequential
                                     multiplier, giving Dxx, Dxy and
                                     sum(y - y_n)
   Slope     pcp_ecg_fit_slope       ``pcp_ecg_slope_divider`` of 94 by 50       124
                                     bits, 49 quotient bits in two clocks each
   Intercept pcp_ecg_fit_intercept   P sum u on the multiplier, ``pcp_divider``  126
                                     of 72 by 14 bits, then the stamp and the
                                     output spacing
   ========= ======================= ========================================== ========

The clock counts are the longest busy runs of each stage for one timed sample
at a sample every 128 clocks, wait for the next stage included (``make
test-one T=ecg_rate``, which prints them). Every stage is below 128 clocks, so
the unit keeps up with the highest rate.

A stage passes its result on in registers that it owns, marked full by a
valid flag. The next stage releases them with a one-clock pulse once it has
passed its own result on, and only then can the stage before write them
again. The update stage takes a sample from the queue only when it is idle.

The slope divider forms only the low 49 quotient bits, the 48 bits of P and
one more. The numerator bits above them are loaded as the partial remainder,
which is exact while they are below the divisor. Otherwise the quotient is
2^48 or more, the first step already gives a one, and the divider puts out
2^48 - 1, the saturated P of the specification. Each non-restoring step takes
two clocks. The low 26 bits of the 52-bit add are made in the first, with the
carry in a register, and the high 26 bits in the second. The divide takes 98
clocks from start to done (``make test-one T=ecg_slope_divider`` checks it
against wide division). A step of one clock missed the clock by about 2.5 ns,
because synthesis builds the add as a single carry chain.

Alone, the clock fit meets the clock at the slow corner with a worst slack
of 1.22 ns (24,135 cells, ``make synth-units SYNTH_UNITS=pcp_ecg_clockfit
BUILDS=small``, and the same in the default build, with the default wire
figures of synthesis and not run again since). Its worst path runs
from the read port of the slot RAM to the difference of arrival times in the
update stage, and the slope divider has at least 4.72 ns to spare.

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
build) add up to 4,920 bits in the clock fit and 1,217 in the front end, the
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
                      responses, outstanding bursts, the words lost after packing and the
                      marker counts that lost bursts return
   pcp_dma_writer     Start, restart and error state, ring offsets, room and fill distances,
                      loss counts since the last marker, register counters and the status outputs
   ================== ==========================================================================

The writer computes the four room flags from its ring offsets and hands them
to the packing, which returns the words it accepted in each clock. Words are
conserved in each module on its own: the packing checks that words taken and
marker words equal the words packed, dropped or still held, and the burst
module that the words pushed equal those written, lost or still in its FIFOs
and bursts.

The writer keeps the position of the next word in its 256-byte block. A loss
marker that is due in the last beat of a block is put after NULL words up to
the block end, which take room like other words. No flush is made between the
first and the last word of a marker, so every marker goes out in one burst.

Each count since the last marker is cleared by the marker word that carries
it. The burst module reads the counts of the marker words in the beats that
leave its FIFO, sums them per burst a clock later and queues the sums until
the responses (depth MAX_OUTSTANDING). A burst that is lost, and a beat that is
discarded after an error, return their sums a clock after the response or
the discard. A marker word lost from the half-beat register returns its count
in the same way. The counts returned by the burst module and by the packing
are registered apart, summed in the next clock and added to the counts since
the last marker in the clock after, so that no carry chain follows the error
decision. They arrive in time for the restart marker, as a restart waits for
the last response and then settles for two clocks (``a_marker_returned``). A marker cut by an error
between its first and last word counts its missing word as a lost other word,
so every lost marker counts three.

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
