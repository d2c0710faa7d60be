Formal proofs
=============

Two of the three correctness invariants of the requirements are checked on
the merge with SymbiYosys: the merge output is time-ordered and conserves
singles, and every event carries exactly one epoch and the merge advances
within a bound after a watermark or a stale timeout. Every check runs on a
4-sector build. Each harness drives the merge's sector inputs from a model of
four ingress units and states its properties as immediate assertions over
small tracking logic. The same properties run as concurrent assertions in the
simulator's tests. ``make formal`` runs the order, epoch and progress checks
(and the coincidence proof, when its make include is present). Each target
fails when a check fails, times out, errors or ends undecided, and prints
each property's result and the depth.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 22 20 10 12 16 20

   * - Invariant
     - Harness
     - Sectors
     - Depth
     - Result
     - Target
   * - Time order and conservation
     - ``dv/formal/merge``
     - 4
     - 11 clocks
     - holds to depth 11
     - ``make formal-merge``
   * - Epochs
     - ``dv/formal/epoch``
     - 4
     - 11 clocks
     - holds to depth 11
     - ``make formal-epoch``
   * - Progress within 16 clocks
     - ``dv/formal/merge`` (``progress.sby``)
     - 4
     - 17 clocks from a constrained free state, 8-bit stamps
     - holds, given the invariants below
     - ``make formal-progress``
   * - Invariants and order lemmas of the progress check
     - ``dv/formal/merge`` (``progress.sby``)
     - 4
     - one clock from any state that meets them, 8-bit stamps
     - proved for every reachable state
     - ``make formal-progress``

The order and epoch checks are bounded model checks (ABC's ``bmc3``) from
reset, not full proofs: a fault that needs more clocks after reset than the
depth to show is not excluded. Their assertions sit in clocked blocks, which
Yosys checks one clock after the state they read, so a depth of 11 checks the
states up to nine clocks after reset. A single can first leave the merge
seven clocks after reset, so the checks cover about three clocks of output.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Wall time
     - Processor time
   * - ``make formal-merge``
     - 699 s
     - 369 s
   * - ``make formal-epoch``
     - 287 s
     - 181 s

These times were measured by ``make formal-merge formal-epoch`` on the shared
8-core machine under a load average of 25 to 45, and the merge check ran past
the 5-minute aim. The last clock took about four minutes of the merge check
and one of the epoch check, so the depth was set to what fits the budget.

Progress check
--------------

The progress bound of the interface specification (PROGRESS_BOUND = 16
clocks after a watermark or a stale timeout) is checked by
``pcp_merge_progress_formal.sv``. A clock counts as stalled when the earliest
single held in the tree is releasable against every live sector's horizon and
every offered single, the output stage is empty and no sector has rejoined
within REJOIN_GUARD (9) clocks. ``a_progress`` fails at the 16th stalled
clock in a row. A run of 16 stalled clocks from reset lies too deep for a
bounded check, so the ``progress`` task starts instead from any state of the
merge and the environment that meets a set of invariants (sorted queues, no
node entry after its children's heads, the frontier before every held single
and the others listed in ``dv/formal/merge/README.rst``), which it assumes at
every clock together with the stale rule below. Every other register starts
free. A depth of 17 clocks then
covers every run of 16 stalled clocks, provided the invariants and the stale
rule hold in every reachable state.

Every task of ``progress.sby`` runs on stamps cut to 8 bits (TIME_W = 8,
the first time mark at 32, TIME_HALF at 128). The cut package is written from
``rtl/pkg/pcp_pkg.sv`` when the task starts. The cut leaves out the upper 40
bits of every stamp register, comparator and subtractor of the merge, which
the order and epoch checks and the simulation cover at 48 bits. It keeps the
order of every time that the harness allows, because they all lie in the
33-LSB window or at all ones, with the first time mark inside the window and
the second after it.

.. list-table::
   :header-rows: 1
   :widths: 16 20 34 30

   * - Task
     - Start
     - Check
     - Result
   * - ``progress``
     - constrained free state
     - ``a_progress``, 17 clocks, ABC's ``bmc3``
     - holds to depth 17, so no run of 16 stalled clocks exists from any
       such start state
   * - ``stale``
     - constrained free state
     - ``a_stale_horizon``, 9 clocks, ABC's ``bmc3``
     - holds to depth 9, which covers every stale declaration
   * - ``invariant``
     - reset
     - ``a_counts``, ``a_guard``, ``a_window``, ``a_mark`` and ``a_promise``,
       k-induction of depth 3 (``smtbmc`` with Yices)
     - proved
   * - ``order``
     - any state that meets the nine invariants, the order lemmas and the
       stale rule, or a reset
     - each invariant and lemma one clock later, 2 clocks of ABC's ``bmc3``
       with CaDiCaL (see below)
     - proved

The progress bound is therefore proved on the cut harness for every
reachable state, under the environment's rules and the quiet rule.
``a_window`` and ``a_promise`` became inductive once they also covered the
singles in the output stage, the registered local time and the bounds that
include their stamp. ``make formal-progress-order`` runs the ``order`` task
alone.

Order lemmas
~~~~~~~~~~~~

The order invariants ``a_sorted``, ``a_heap``, ``a_frontier`` and
``a_stale`` are not inductive alone. They hold because every later single of
a subtree is at or after the bound its root registered, which ties each
node's bound to its children's state a clock earlier and, at the leaves, to
the environment's promises. The lemmas, listed in
``dv/formal/merge/README.rst``, write that chain down. Each sector's lowest
later time is kept from the environment's records: the held offer, else one
past the rejoin time while the sector is drained and stale, else the later of
one past its last promise and its last accepted single. Every bound that a
node tests against must let through only singles at or before that time, or,
when it is stale, only singles at or before the floor while that sector cannot
yet show a newer bound.

The lemmas need no addition. The whole set, with the nine invariants and
``a_stale_horizon``, is inductive in one step, and the ``order`` task proves
it by a bounded model check of two clocks from any state, reset included,
whose first clock meets all of them (``ORDER_STEP``). Every register starts
free except the one that marks that clock. The step is decided only with the
larger lemmas cut into pieces per node, per sector and per lower queue, which
together state exactly the properties assumed on the first clock. On the
whole lemmas the solvers gave no answer. The earlier k-induction of depth 3
with Yices ran to its 1,500 s limit, one step of ``smtbmc`` ran 9 minutes
with Yices and 5 with Bitwuzla without an answer, and ABC's ``bmc3`` left ten
of the 21 properties undecided after 45 s each.

The quick counterexample of ABC's ``ind -F 1``, once taken to show that the
set is not one-step inductive, shows nothing of the kind. That command checks
the properties on one free clock with no induction hypothesis, and without
``fold`` ABC's ``ind`` also drops the harness's assumptions. On a design of
a few lines whose assertion repeats its assumption, ``ind -F 2`` without
``fold`` reports the proof undecided. With ``fold``, ``ind -F 2`` is the
one-step induction, and it was stopped undecided after 5 minutes.

Stale declarations
~~~~~~~~~~~~~~~~~~

The ``progress`` task assumes that a sector goes stale only when the merge's
rejoin time (``o_frontier``) is at or after its horizon. Without that rule an
earlier version of the harness found a 16-clock stall in which every sector
was stale, the held single lay after the rejoin time and local time stood
still, so the single waited for ``L - DISORDER_BOUND`` to pass it.

The ``stale`` task proves the rule as ``a_stale_horizon`` from a weaker
assumption, that a sector goes stale only after its horizon has held still for
STALE_QUIET (8) clocks while live. The ingress meets that assumption: its
stale declaration waits, besides STALE_TIMEOUT clocks without a beat and an
empty pipeline, until its horizon output has not changed for 8 clocks, and
its assertion ``a_stale_quiet`` checks in every simulation that the horizon
at a declaration equals the one 8 clocks before. The ingress rule itself is
not part of a formal check.

Before that wait was added, the last beat of a sector could wait in stage 4
for as long as a full sorter waited on the merge, and the clock in which it
left moved the horizon and emptied the pipeline, so ``go_stale`` could rise in
the next clock. A horizon takes six clocks to reach the rejoin time (the
leaf, four node levels and ``lead_r``). Runs of the ``stale`` and
``progress`` tasks and of a bounded check from reset, on copies of the
harness with the quiet length changed, gave:

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Rule
     - Check
     - Result
   * - 6 still clocks
     - ``stale``, 9 clocks
     - ``a_stale_horizon`` holds (68 s)
   * - 5 still clocks
     - ``stale``, 9 clocks
     - ``a_stale_horizon`` fails at step 5 (66 s)
   * - 1 still clock
     - ``stale``, 9 clocks
     - ``a_stale_horizon`` fails at step 1 (58 s)
   * - horizon unchanged on the clock of the declaration, no stale rule
     - ``progress``, 17 clocks
     - ``a_progress`` holds (468 s)
   * - horizon unchanged on the clock of the declaration
     - bounded check from reset of ``a_stale``, 11 clocks
     - ``a_stale`` fails at step 8 (55 s)

In the failing trace every horizon moves to the top of the window one clock
before all four sectors go stale, sector 1 holds a single at offset 26 and
the rejoin time follows local time less DISORDER_BOUND at offset 24. The
nodes pass a stale side only up to the floor, which follows the rejoin time,
so that single waits until local time less DISORDER_BOUND reaches it, with no
bound in clocks. The 8 still clocks of the ingress exclude that trace.

Times
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Task
     - Wall time
     - Processor time
   * - ``progress``
     - 405 s
     - 381 s
   * - ``stale``
     - 82 s
     - 71 s
   * - ``invariant``
     - 40 s
     - 38 s
   * - ``order``
     - 212 s
     - 222 s

These times were measured by ``make -j2 formal-progress`` on the shared 8-core
machine under a load average of 7 to 11. The four tasks took 712 s of
processor time together, about 2 minutes past the 10-minute aim, and
``make formal`` and ``make ci`` run them. The ``order`` task alone took
222 s, within its aim of 5 minutes, and about 100 s of that is the building
of its model. On 48-bit stamps the same ``progress`` task
was stopped undecided in step 16 after 26 minutes.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Property
     - Harness
     - Statement
   * - ``a_order``, ``a_lanes``
     - merge
     - Every single taken from the output is at or after the previous one in
       (time, sector) order, and lane 1 carries a single only after one in
       lane 0.
   * - ``a_sequence``, ``a_accepted_first``, ``a_payload``
     - merge
     - Each sector's singles leave in the order they were accepted, each
       exactly once, with their time, energy and tag, and nothing leaves that
       was not accepted. The merge has no drop path, so no loss is counted
       there.
   * - ``a_range``
     - merge
     - Every taken single has a sector of the build and a time in the window.
   * - ``a_tag_kept``
     - epoch
     - A single leaves with the tag it was accepted with.
   * - ``a_epoch_split``, ``a_mark_placement``, ``a_mark_once``
     - epoch
     - Singles taken before the flagged time mark carry the old tag and are
       before the mark, those taken after it carry the new tag and are at or
       after it, and the mark leaves once.
   * - ``a_commit_flag``, ``a_flag_once``
     - epoch
     - A mark carries the flag exactly when a commit is pending with its
       time, and one mark at most carries it.
   * - ``a_progress``
     - progress
     - No 16 clocks in a row pass with the earliest held single releasable,
       the output stage empty and no rejoin within 9 clocks.
   * - ``a_stale_horizon``
     - progress (``stale``)
     - A sector whose horizon held still for 8 clocks while live goes stale
       with the rejoin time at or after that horizon.
   * - order lemmas
     - progress (``order``)
     - Listed in ``dv/formal/merge/README.rst``, and proved there with the
       nine invariants.

Harness limits
--------------

Each harness keeps every time in a window of 33 LSBs around the first time
mark, so the 48-bit wrap and every later mark are left out. The harnesses
leave out the ingress itself: the epoch tag is given to each single by the
specification's rule with no calibration offset, so the tag decision in
``pcp_ingress``, the rule that a horizon past ``T + 2048`` gives every later
single the new tag, and calibration offsets are covered only by simulation. A
rejoin while the sector still offers a single is left out. The README.rst
file of each harness lists its assumptions.

The merge harnesses place stale and recovery markers but state no property
of them. Their placement order, and their place ahead of every single loaded
into the output lanes after them, are checked in every test of the merge
testbench and aimed at by merge_marker_order.

No sector goes stale within six clocks of reset, and none offers a single or
goes stale within six clocks of its rejoin. Without that assumption the epoch
check found two traces in which the first time mark left ahead of an earlier
single. In the first, all four sectors went stale two clocks after their
first singles were accepted. In the second, a sector rejoined, offered a
single on the next clock and went stale again one clock later. In both the
frontier followed ``L - DISORDER_BOUND`` past singles still in the tree,
before the bounds that cover them had climbed to the root. The ingress cannot
produce either trace: its pipeline holds the first beat after reset or after
a rejoin for more than six clocks, and a sector is declared stale only with
an empty pipeline.

Simulation checks
-----------------

``dv/unit/merge/pcp_merge_props_sva.sv`` is bound into every ``pcp_merge``
in the merge unit testbench and in the top-level testbench. It keeps the
singles held by the merge per sector and checks, in every test of both
benches:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``p_single_once``
     - Every single taken from the output matches a held single of its
       sector in time, energy, tag and crystal, which is then removed.
   * - ``p_held_room``
     - No sector has more than 32 singles held.
   * - ``p_order``
     - Singles leave in (time, sector) order, modulo 2^48. The check restarts
       while every sector is stale and nothing is held, because local time
       may jump then.
   * - ``p_single_after_mark``
     - A single taken after a time mark is at or after it.
   * - ``p_mark_after_singles``
     - A time mark is strictly after every single taken since the previous
       mark.
   * - ``p_flag_at_commit``
     - A mark carries the commit flag exactly when a commit is pending with
       its time.
   * - ``p_flag_once``
     - One mark at most carries the flag while a commit is pending.
   * - ``p_stale_horizon``
     - A sector declared stale after its horizon held still for 8 clocks
       while live has the rejoin time at or after that horizon.
   * - ``p_progress``
     - The output is valid at least once in every 16 clocks while the
       earliest held single is releasable and the output is ready, except
       within 9 clocks of a rejoin.

The checks are made at each clock edge from the state before it and
registered, so an assertion reports one clock after its event. The
Verilator builds of the top-level testbench leave the checker out.

``dv/unit/merge/pcp_merge_order_sva.sv`` is bound into every ``pcp_merge``
of the merge unit testbench only. It reads the tree's queues, bounds and
latest promises and keeps each sector's records as the formal environment
does, and it states the order invariants and lemmas of the order tasks on
the full 16-leaf tree at 48 bits, modulo 2^48.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Formal counterpart
   * - ``p_queue_sorted``
     - ``a_sorted``, and node entries under their own node
   * - ``p_heap``
     - ``a_heap`` and ``a_deep``
   * - ``p_frontier_held``
     - ``a_frontier``
   * - ``p_stale_lead``
     - ``a_stale``
   * - ``p_pending``, ``p_taken``
     - ``a_pending``, ``a_taken`` and ``a_stale_lead``
   * - ``p_ahead``, ``p_held_bound``, ``p_future_bound``
     - ``a_ahead``, ``a_held_bound`` and ``a_future_bound``
   * - ``p_floor``, ``p_cand``, ``p_out``, ``p_newest``
     - ``a_floor``, ``a_cand``, ``a_out`` and ``a_newest``

The lemmas hold only for sector inputs that keep the formal environment's
rules, the quiet rule among them, so the checker stops at the first clock on
which a test breaks one of them and prints that clock and the number of
clocks it checked. The tests that drive stale sectors, rejoins, local time
jumps or random start states break a rule within the first few clocks, so
there the checks cover little:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Tests
     - Clocks checked after the last reset
   * - merge_random, merge_ties, merge_watermarks, merge_marks, merge_loss,
       merge_backpressure, merge_reset, merge_rate_16
     - all
   * - merge_all_stale, merge_stale_jump, merge_marker_stall,
       merge_marker_order
     - 6,432 of 13,253, 3,385 of 1,806,819, 1,240 of 30,427 and 208 of
       21,545
   * - merge_wrap, merge_stale_rejoin, merge_unused_leaves_4,
       merge_unused_leaves_5, merge_random_init, merge_quick_rejoin,
       merge_rejoin_race, merge_marker_flood, merge_reset_short
     - fewer than 60

Deliberate faults
-----------------

To show that the progress and order checks can fail, deliberate test bugs
were applied to copies of ``rtl/merge`` and run against them. They are not
part of the product or of any target.

.. list-table::
   :header-rows: 1
   :widths: 35 30 35

   * - Deliberate test bug
     - Run
     - Result
   * - The output stage takes a single only in one clock of every 32
       (a 5-bit counter gates ``head0_before_mark``).
     - merge_random (seed 1) with ``RTL_DIR`` at the copy
     - fails, ``p_progress`` fires 193 times and the longest releasable wait
       is 31 clocks (6 clocks on the unchanged RTL, which passes)
   * - The same bug.
     - ``progress`` task on 48-bit stamps, ABC ``bmc3``
     - fails, ``a_progress`` at step 16 after 849 s of processor time
   * - The same bug.
     - ``progress`` task as it is now, on 8-bit stamps, ABC ``bmc3``
     - fails, ``a_progress`` at step 16 after 230 s of processor time
   * - The rejoin time never takes the latest promise of the tree
       (``lead_source_valid`` is ``all_stale`` alone).
     - ``stale`` task, ABC ``bmc3``
     - fails, ``a_stale_horizon`` at step 8 after 87 s of processor time
   * - The same bug.
     - merge_stale_rejoin (seed 8) with ``RTL_DIR`` at the copy
     - fails, ``p_stale_horizon`` fires 4 times beside the order and
       progress checks
   * - A node's second pick takes the second single of the first pick's
       side without comparing it (``second_a`` is 1).
     - merge_random (seed 1) with ``RTL_DIR`` at the copy
     - fails, ``p_queue_sorted`` fires 6,248 times and ``p_heap`` 6,285
       times, beside every other order check and ``p_order``
   * - ``clears_bound`` lets every single pass a side that has no head.
     - merge_random (seed 1) with ``RTL_DIR`` at the copy
     - fails, ``p_heap`` fires 3,083 times and ``p_held_bound`` 2,370 times,
       beside the other order checks and ``p_order``
   * - The frontier candidate keeps the stamp of an inclusive bound instead
       of the time before it.
     - merge_ties (seed 2) with ``RTL_DIR`` at the copy
     - fails, ``p_frontier_held`` fires 595 times and ``p_cand`` 1,233
       times, beside the RTL's ``a_after_frontier`` (merge_random fails on
       ``a_after_frontier`` alone, having no ties)
   * - A stale leaf takes any offered single, not only those at or before
       ``lead_r``.
     - merge_all_stale (seed 9) with ``RTL_DIR`` at the copy
     - passes: the checker stops at clock 6,431, where the test breaks the
       quiet rule, so ``p_stale_lead`` is not exercised while every sector
       is stale
   * - The same bug.
     - ``order`` task, ``dv/formal/run_sby.sh`` on a copy of ``progress.sby``
       beside the copy of ``rtl``
     - fails, ``a_stale_lead`` at step 1 after 136 s of processor time
   * - ``clears_bound`` lets every single pass a side that has no head.
     - ``order`` task, the same way
     - fails at step 1 after 152 s of processor time, on the ``a_heap``,
       ``a_deep`` and ``a_ahead`` pieces of node 4
   * - ``clears_bound`` lets a single pass a stale side beyond the floor.
     - ``order`` task, the same way
     - fails, the ``a_ahead`` piece of node 4 and sector 0 at step 1 after
       150 s of processor time
   * - A node's second pick takes the second single of the first pick's
       side without comparing it (``second_a`` is 1 where ``a1_before_b0``
       decides).
     - ``order`` task, the same way
     - fails at step 1 after 155 s of processor time, on the ``a_heap``
       piece of node 4 and the ``a_deep`` piece of node 4 over node 9
   * - The frontier candidate keeps the stamp of every inclusive source
       (output stage, root head or bound) instead of the time before it.
     - ``order`` task, the same way
     - fails at step 1 after 158 s of processor time, on the ``a_cand``
       pieces of nodes 1, 2, 4 and 9

Pairing proof of the coincidence unit
-------------------------------------

The first invariant of the requirements, every windowed single paired
exactly once with each partner inside the window, is checked on
``pcp_coinc`` by ``make formal-coinc`` (harness in ``dv/formal/coinc``, whose
README.rst lists its assertions and assumptions). It is a bounded model
check with ABC's ``bmc3`` on a unit with reduced sizes (SLOT_DEPTH 8,
LINE_SLOTS 8, DELAY_CREDITS 6, BUFFER_DEPTH 4, QUEUE_DEPTH 8, HOLD_DEPTH 4).
Four singles of one epoch enter two a clock after reset, each at one of
eight times on both sides of the prompt and delayed window edges (W = 250,
D = 8000 LSBs, policy ALL, every sector pair passing), with the output always
ready. At the last step every due pair must have left exactly once.

The depth is ``FORMAL_COINC_DEPTH`` (default 24 steps). A due pair that has
not left by the last step fails the check, so a depth too short for the
pipeline fails rather than passes.

The check leaves out tokens, commits and the hold, DISCARD and BEST, the
field-of-view mask, WINDOW_FULL and DELAY_FULL, the 48-bit wrap, other times,
output backpressure, a late horizon and a reset in mid-stream, and every wait
that a full ring, buffer or queue of the default sizes causes. The unit tests
cover these against the model, with ``pcp_coinc_pairing_sva`` bound into
both coincidence testbenches.

``make formal-coinc`` is part of ``make formal`` and passed at depth 24 on
the unit with its match stages cut into several clocks, in 577 s of processor
time and 615 s of wall time. It passed at depth 24 again after the decision
moved its state read into the verdict clock and took the last time two clocks
late, in 501 s of processor time and 931 s of wall time on a loaded machine. On the unit before that cut it passed at depth
18, and a copy of that RTL with an injected output fault (lane 1 repeating
lane 0 whenever lane 1 is idle) made ``bmc3`` find a failing assertion in
frame 8.
