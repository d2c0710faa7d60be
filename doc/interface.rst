Pisolite-CP interface specification
====================================

Pisolite-CP is the coincidence processor of a 16-sector, 32,768-crystal
time-of-flight PET scanner with cardiac gating. Each detector sector sends
singles on its own AXI4-Stream link. The block calibrates and sorts them per
sector, merges them into one time-ordered stream, forms prompt and delayed
coincidences, tags each coincidence with its heartbeat and cardiac gate, and
writes 64-bit list-mode words into a ring buffer in host memory through an
AXI4 write master. The host programs it through an APB4 slave. Every
acquisition setting can be changed during a scan, and each change takes effect
at a defined point of the list-mode stream.

This document specifies what is seen at the ports and in host memory. It is
the reference for the transaction-level model and the tests.

Build parameters
----------------

=============== ================== ======= ==========================================
Parameter       Legal values       Default Meaning
=============== ================== ======= ==========================================
N_SECTORS       4 to 16            16      Sector links, numbered 0 to N_SECTORS-1
N_CRYSTALS      512, 1024, 2048    2048    Crystals per sector
MAX_GATES       32                 32      Largest gate count
SORTER_DEPTH    32                 32      Entries of each sector's sorter
=============== ================== ======= ==========================================

A crystal is identified within its sector by a local ID below N_CRYSTALS and
in the list-mode by a 15-bit global ID, ``sector * 2048 + local ID``.

Clock, reset and scanner time
-----------------------------

The block has one clock, ``i_clk`` (64 MHz nominal), and one synchronous
active-low reset, ``i_rst_n``. The ECG data-ready line and the R-trigger input
are asynchronous and are synchronized inside the block.

Scanner time is a 48-bit count with a 4 ps LSB. It wraps every 1,126 s, so
every comparison of two times is modular: time a is before time b when
``(b - a) mod 2^48`` lies in the open interval (0, 2^47). "After", "at or
before" and "max" below are meant in this order. Subtraction of times is
modulo 2^48.

The block keeps local scanner time L. Clock edges are numbered from n = 0, the
first rising edge of ``i_clk`` at which ``i_rst_n`` is sampled high. Local time
sampled by the logic at edge n is ``L(n) = floor(n * TIME_STEP / 2^16) mod
2^48`` while TIME_STEP is unchanged since reset, so L(0) = 0. TIME_STEP holds scanner LSBs per clock with a 16-bit
fraction (3906.25 at 64 MHz). The system starts the detector modules' time
base at the same instant as local time. The tests use a larger step to
compress cardiac time. Local time is used only for the timestamp range check,
trigger times, missed-beat decisions and commit scheduling.

Time marks fall on ``M_k = k * 250,000,000 mod 2^48`` for k = 1, 2, 3 and so
on (every 1 ms of scanner time). There is no mark at time zero.

Cardiac times (gate delay, RR limits, latencies) are held in coarse units of
2^16 LSBs (262.144 ns) in 24-bit fields. A coarse value c stands for the
scanner interval ``c * 2^16``.

Ports
-----

All signals are synchronous to ``i_clk`` unless marked asynchronous.

.. table:: Clock, reset, interrupt

   ========== ===== ===== ===================================================
   Port       Dir   Width Description
   ========== ===== ===== ===================================================
   i_clk      in    1     Clock
   i_rst_n    in    1     Synchronous reset, active low
   o_irq      out   1     Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   ========== ===== ===== ===================================================

.. table:: Sector links, one AXI4-Stream slave per sector

   ================= ===== ================== =================================
   Port              Dir   Width              Description
   ================= ===== ================== =================================
   i_sector_tvalid   in    N_SECTORS          TVALID of each link
   o_sector_tready   out   N_SECTORS          TREADY of each link
   i_sector_tdata    in    N_SECTORS x 128    TDATA of each link
   ================= ===== ================== =================================

.. table:: Host memory, AXI4 write master (128-bit data, 64-bit address)

   ============== ===== ===== ====================================================
   Port           Dir   Width Description
   ============== ===== ===== ====================================================
   o_axi_awid     out   4     Always 0
   o_axi_awaddr   out   64    Burst address, a multiple of 16
   o_axi_awlen    out   8     Beats minus one, 0 to 15
   o_axi_awsize   out   3     Always 4 (16 bytes)
   o_axi_awburst  out   2     Always 1 (INCR)
   o_axi_awlock   out   1     Always 0
   o_axi_awcache  out   4     Always 4'b0011
   o_axi_awprot   out   3     Always 0
   o_axi_awqos    out   4     Always 0
   o_axi_awvalid  out   1
   i_axi_awready  in    1
   o_axi_wdata    out   128   Word at the lower address in bits [63:0]
   o_axi_wstrb    out   16    Always all ones
   o_axi_wlast    out   1
   o_axi_wvalid   out   1
   i_axi_wready   in    1
   i_axi_bid      in    4     Ignored
   i_axi_bresp    in    2     OKAY (0) or an error (2, 3); EXOKAY is taken as an error
   i_axi_bvalid   in    1
   o_axi_bready   out   1     High outside reset
   ============== ===== ===== ====================================================

The master only writes. It has no read address or read data channel, and an
interconnect port that needs them must tie ARVALID low and RREADY high. Every
burst uses ID 0, so responses return in issue order. The write data of a burst
is never presented before its address.

.. table:: Register port, APB4 slave

   ============== ===== ===== =========================================
   Port           Dir   Width Description
   ============== ===== ===== =========================================
   i_apb_psel     in    1
   i_apb_penable  in    1
   i_apb_pwrite   in    1
   i_apb_paddr    in    18    Byte address, bits [1:0] ignored
   i_apb_pwdata   in    32
   i_apb_pstrb    in    4     Must be all ones on a write
   i_apb_pprot    in    3     Ignored
   o_apb_prdata   out   32
   o_apb_pready   out   1
   o_apb_pslverr  out   1
   ============== ===== ===== =========================================

.. table:: ECG ADC (SPI master) and R-trigger

   ============== ===== ===== ==================================================
   Port           Dir   Width Description
   ============== ===== ===== ==================================================
   o_ecg_sclk     out   1     SPI clock, idle low
   o_ecg_cs_n     out   1     Chip select, idle high
   o_ecg_mosi     out   1     Idle low
   i_ecg_miso     in    1
   i_ecg_drdy_n   in    1     Data ready, asynchronous, active low
   i_rtrig        in    1     Patient-monitor R-trigger, asynchronous, rising edge
   ============== ===== ===== ==================================================

The SPI master and the data-ready line are specified under ECG acquisition.

Sector links
------------

A transfer takes place on a clock edge where TVALID and TREADY are both high.
Each link accepts one beat per clock. TREADY is low only while the link's
sorter is full and its oldest entry is releasable but not taken by the merge,
or for at most two clocks while a host access to that sector's crystal table
is served, or during reset.

The links together take singles at the rate of the coincidence unit, which is
below the two singles a clock of the merge. Above it the merge holds the
sorters, so the links are held with TREADY low for the excess. The rate in
singles a clock also falls when singles lie further apart in scanner time
than in clocks, as with a larger TIME_STEP.

.. table:: TDATA layout

   ========= ========= ======================================================
   Bits      Field     Description
   ========= ========= ======================================================
   127:126   kind      0 single, 1 idle, 2 and 3 reserved
   125:80    reserved  Ignored
   79:64     crystal   Local crystal ID (single)
   63:60     reserved  Ignored
   59:48     energy    Raw energy, 12 bits (single)
   47:0      time      Raw timestamp (single) or watermark (idle)
   ========= ========= ======================================================

An idle beat carries the sector's time watermark w. It promises that every
later single on that link has a raw timestamp strictly after w. A sector may
send its singles out of order by up to DISORDER_BOUND = 250,000 LSBs (1 us):
every later single has a raw timestamp at or after the largest raw timestamp
sent so far minus DISORDER_BOUND.

Ingress processing
------------------

Each beat is processed in this order. Every single is dropped at the first
check it fails, and counted in exactly one per-sector counter.

1. A beat of a reserved kind is dropped and counted as INVALID.
2. An idle beat updates the watermark term of the horizon (below) and
   produces nothing else.
3. A single whose local crystal ID is not below N_CRYSTALS is dropped and
   counted as INVALID.
4. The epoch tag of the single is decided from its raw timestamp t (see
   Commits). All following steps use the settings of that tag.
5. A single whose raw timestamp lies more than ``TS_RANGE * 4096`` LSBs before
   or after the local time at the clock it is accepted is dropped and counted
   as RANGE. The modular distance is used.
6. Calibration. With CAL_ENABLE set, the crystal table entry of the single's
   crystal in the bank selected by BANK gives gain g (12 bits, unsigned, 11
   fraction bits, 2048 = 1.0) and offset o (12 bits, signed, in scanner LSBs).
   Corrected energy is ``min(4095, (energy * g) >> 11)`` and corrected time
   is ``t + o``. With CAL_ENABLE clear, energy and time pass unchanged.
7. A single whose corrected energy lies outside ``[ENERGY_LOW, ENERGY_HIGH]``
   is filtered. It is counted as FILTERED and is not a loss.
8. A single whose corrected time is at or before the sector's horizon H is
   late. It is dropped and counted as STALE_LATE when H was set by a rejoin
   (below) and the single is at or before that rejoin time, and as LATE
   otherwise.
9. Any other single enters the sorter and is counted as SINGLES.

The horizon H promises that every single that the sector will still release
has a corrected time strictly after H. After reset H is ``2^48 - 1`` and no
latest timestamp is known. H only moves forward and is the maximum of:

* the watermark term ``w - 2048`` of the last idle beat, because the
  calibration offset can move a single up to 2048 LSBs earlier;
* the disorder term ``t_latest - DISORDER_BOUND - 2049``, where t_latest is
  the latest raw timestamp of a single that passed the range check (step 5)
  since reset or rejoin, filtered and late singles included;
* the time of an entry released by force (below);
* the rejoin time (below).

The sorter releases its oldest entry, in corrected time, when that entry is
at or before H. Entries with equal corrected times leave in arrival order.
When the sorter holds SORTER_DEPTH entries, a single arrives and the oldest
entry is not releasable, that entry is released anyway, H moves to its time,
and the forced release is counted as FORCED. The arriving single is then
checked against the new H, so one at or before the forced entry is dropped as
LATE. The horizon terms take effect in stream order, after every earlier
single has entered the sorter. A single's own horizon terms are in H when its
forced-release check is made. With 1 us of disorder the
32-entry sorter is free of forced releases up to about 10 Mcps in one sector.

A sector whose TVALID stays low for STALE_TIMEOUT consecutive clocks is
declared stale. Its latest timestamp and its horizon terms are discarded, its
sorter drains into the merge without waiting for the horizon, and it no
longer holds back the merge. A sector is declared stale only once no beat
of it is still in the ingress pipeline and its horizon has not changed for 8
clocks, which can delay the declaration by a few clocks. The first beat offered (TVALID high) by a stale sector rejoins
it. The sector's horizon restarts at the merge's rejoin bound (the rejoin
time), and singles at or before it are dropped as STALE_LATE. The rejoin
bound is at or after the frontier F: it is the latest time promised by any
live sector's horizon or held by a drained single of a stale sector, so that
the rejoining sector can never send a single before one already merged. Backpressure never makes a sector stale, because silence is
measured on TVALID.

A sector's stale declaration or rejoin waits while a stale or recovery marker
of that sector (see Merge) has not yet left the merge. A held declaration is
made in the first clock after the marker has left. A held rejoin keeps TREADY
low, and the waiting beat rejoins the sector once the marker has left. Every
stale declaration and every rejoin therefore places its own marker, however
long the merge output is backpressured.

Merge
-----

The merge forms one stream of all released singles, ordered by corrected time,
then by sector number, then by arrival within the sector. It is never waiting
on a stale sector or on a sector that the build does not have.

The merge frontier F is the largest time for which the merge knows that every
single it will still output is strictly after F. When every sector is stale F
follows ``L - DISORDER_BOUND``. F never moves backward.

Tokens are inserted into the stream as follows.

* Time mark M_k is placed after every single before M_k and before every single
  at or after M_k. It is emitted once F is at or after ``M_k - 1`` or a single
  at or after M_k is next. Marks are emitted in order and none is skipped.
  The mark whose time equals a pending time-mark commit carries the commit
  flag.
* A stale marker (sector, F) is placed when a sector is declared stale, with
  the frontier at that clock.
* A recovery marker (sector, rejoin time) is placed when a stale sector
  rejoins.
* Stale and recovery markers leave in the order in which they were placed,
  markers placed in the same clock in sector order, and every single that
  leaves the merge after a marker was placed follows that marker in the
  stream, so the frontiers of the STALE words never move backward. A single
  leaves the merge when it enters the merge's output register.
* A time mark takes the output for one clock, and the loss reports after it
  leave at one per clock. The next mark waits for them.
* Loss reports follow each time mark: one token per ingress counter of cause
  INVALID, RANGE, LATE or STALE_LATE and per sector whose count changed since
  the previous report, carrying the increase.

After a watermark that raises the minimum horizon, or after a stale timeout,
the merge output advances within PROGRESS_BOUND = 16 clocks, provided its
output is not backpressured.

Coincidence processing
----------------------

The coincidence unit sees the merge stream. Each single s has its corrected
time t_s, corrected energy, global crystal ID, sector and epoch tag. The
settings W (window), D (delay), the field-of-view mask and the policy of a
pair are those of the epoch tag of its earlier single (the opener), written
W_a for opener a.

Prompt pairs
~~~~~~~~~~~~

Every single opens its own prompt window. For single b, its earlier partners
are the singles a before b in the merge stream with ``t_b - t_a <= W_a`` whose
windows are not full. Each such (a, b) is a candidate prompt pair. At most
OPEN_MAX = 8 windows can be open at once: a single b that has 8 or more
earlier partners is dropped from coincidence processing (it forms no pair,
prompt or delayed, opens no window, is no live single for delayed windows and
counts in no multiplicity) and is counted as WINDOW_FULL.

A window is full once OPEN_MAX = 8 later singles have taken its opener as an
earlier partner (a dropped single takes none). A later single inside a full window, dropped or not, does
not count it as an earlier partner, and the first such single counts the
window once as WINDOW_FULL. Within one epoch a window never becomes full,
because no span of W holds more than OPEN_MAX live singles of the epoch, so
the limit acts only where windows of different widths meet around a commit
(an old single with W = 8 ns followed by new singles with W = 1 ns can see
about 64 later singles in its span). It bounds the number of later singles
that any single's state waits for, so the unit never waits for good on a
legal stream.

The multiplicity m(s) of a single is the number of its earlier partners plus
the number of later singles that have s as an earlier partner.

A candidate pair passes the mask when the field-of-view bit of its two
sectors is set (row min(sector), column max(sector)). The policy then decides
which passing pairs are emitted:

* ALL (1): every passing pair.
* DISCARD (0): a passing pair (a, b) with ``m(a) = 1`` and ``m(b) = 1``.
* BEST (2): each single s with at least one passing pair chooses its best
  partner p(s), the partner in a passing pair with s whose energy sum with s
  is largest, the partner earliest in the merge stream on a tie. A passing
  pair (a, b) is emitted when ``p(a) = b`` and ``p(b) = a``.

The multiplicity counts partners whether or not their pairs pass the mask.

Delayed pairs
~~~~~~~~~~~~~

Every single a that opened a prompt window also opens a delayed window
``[t_a + D_a, t_a + D_a + W_a]``. Its delayed partners are the later singles c
of the live stream with corrected time inside that window, closed at both
ends. Each such (a, c) is a candidate delayed pair. A delayed window pairs
only with the opener, never with the other live singles in it, which form
their own prompt pairs.

A delayed window takes at most OPEN_MAX = 8 live singles. The next live single
inside a window that holds 8 leaves it out, closes it and counts it as
DELAY_FULL. As with prompt windows this happens only where windows of
different widths meet around a commit.

The delayed multiplicity of an opener is the number of live singles paired
with its delayed window, and that of a live single is the number of delayed
windows paired with it. The mask and the policies apply to delayed pairs
exactly as to prompt pairs, with these multiplicities and with the energy sums
of the opener and the live single.

The delay line holds up to DELAY_LINE_DEPTH = 64 openers. An opener takes an
entry when it opens its delayed window, and the entry is given back when that
window closes. A window is closed by the first later live single whose time is
past ``t_a + D_a + W_a``, by a live single that leaves it out as DELAY_FULL
(see below), or by the hold as HOLD_CLOSED. A window that no live single
closes before the merge horizon passes its end is given back by the next live
single, as if that single had closed it. An entry given back by live single x
can be taken again only by an opener at least RETURN_PLACES = 6 places after x
in the merge stream of singles, where every single counts, dropped or not, and
tokens do not. Single x and the five singles right after it therefore still
find the entry taken. The number covers the three clocks from the admission of
a single to the return of its credits, at two singles a clock. An opener that
finds all 64 entries taken opens no delayed window and is counted as
DELAY_FULL. An entry freed by HOLD_CLOSED returns at a time that depends on
clock timing. A live single contained in more than OPEN_MAX delayed windows
that are not full is paired only with the OPEN_MAX of them that start
earliest, whatever their epoch tags, and each window left out is closed and
counted as DELAY_FULL. Windows that start at the same time are ranked by the
merge order of their openers. Around a commit the windows of the old and new
tags are matched side by side with their own settings, but the limit of
OPEN_MAX and the delay line's 64 entries are shared by both tags.

Pair fields
~~~~~~~~~~~

Crystal A of a pair is the single with the lower global crystal ID (the
earlier single when the IDs are equal), and crystal B the other one. The TOF
difference is the time of B minus the time of A, a 13-bit signed count of
scanner LSBs. For a delayed pair the opener's time is shifted by D, so the
TOF is taken between ``t_a + D_a`` and the live single's time.

Each coincidence has a key: the corrected time of its later single (b for a
prompt, the live single c for a delayed). The key is used for gating.

Output order of the coincidence unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each coincidence is anchored at its later single (b or c) in the merge stream.
Within an epoch, coincidences follow the merge order of their anchors. Those
that share an anchor are ordered prompts first, then delayeds, each by the
merge order of the opener. Tokens keep their place in the merge stream, after
every coincidence anchored before them and before every coincidence anchored
after them.

A coincidence belongs to the epoch of its opener's tag. Around the flagged time
mark that applies a time-mark commit, the order is:

1. every coincidence of the old epoch, wherever it is anchored, with the tokens
   placed before the flagged mark;
2. the flagged time mark;
3. the new-epoch coincidences anchored before the flagged mark, in order;
4. everything after the flagged mark, in the order above.

The new-epoch items of steps 3 and 4 wait in a hold of HOLD_DEPTH = 64 items
until the old epoch is complete. If the hold fills first, every old-epoch
delayed window that is still open is closed at once, each counted as
HOLD_CLOSED, and the flagged mark is released. Old-epoch coincidences that
were already decided may then follow the mark. The input never waits on the
hold. These cases depend on clock timing and are checked by conservation.

The coincidence unit adds a loss report after each time mark for each of its
causes WINDOW_FULL, DELAY_FULL and HOLD_CLOSED whose count changed.

ECG acquisition
---------------

The ECG path reads a 24-bit biopotential ADC at a nominal 2 kSPS through an
SPI master, times every sample on scanner time, and feeds the R-wave
detector. Its settings are ECG_CTRL and SPI_DIV (host interface) and the
lead-off and detector settings of the R-wave class.

SPI frames
~~~~~~~~~~

The master uses SPI mode 0. SCLK idles low, each half period lasts SPI_DIV
clocks (1 to 255), MOSI and MISO change after a falling edge of SCLK (the
first bit is driven when CS_N falls), and both sides sample on the rising
edge. CS_N falls SPI_DIV clocks before the first rising edge of SCLK and rises
SPI_DIV clocks after the last falling edge, and stays high for at least
SPI_DIV clocks between frames. Bits are sent most significant first.

.. table:: Frames

   ========= ===== ============================================================
   Frame     Bits  Content
   ========= ===== ============================================================
   START     8     MOSI 0x08, sent when ENABLE is set
   STOP      8     MOSI 0x0A, sent when ENABLE is cleared, after a frame in
                   progress ends
   DATA      24    MOSI low, MISO the sample in two's complement
   ========= ===== ============================================================

After START the ADC converts continuously and pulls ``i_ecg_drdy_n`` low when
a sample is ready. The master starts a DATA frame for each falling edge of
``i_ecg_drdy_n``. The ADC may raise ``i_ecg_drdy_n`` at any time after the
first falling edge of SCLK in the frame.

The outputs are registered. SPI_DIV is read when a frame starts, and CS_N
stays high for SPI_DIV + 1 clocks or more between frames. MISO is sampled at
the clock edge that raises SCLK, and MOSI is low from the last falling edge of
SCLK on. A DATA frame lasts 49 SPI_DIV clocks with CS_N low.

.. table:: Frame start

   ====== ===========================================================================
   Frame  CS_N falls at
   ====== ===========================================================================
   START  Edge w + 2, where edge w completes the write that sets ENABLE, or two
          clocks after ECG_STATUS.IDLE is set if ENABLE is set while STOP is sent
   DATA   Edge e + 4 for an arrival at edge e, or SPI_DIV + 1 clocks after the
          previous CS_N rise if that is later
   STOP   Edge w + 3, where edge w completes the write that clears ENABLE, or
          SPI_DIV + 1 clocks after the CS_N rise of a frame in progress if that is
          later
   ====== ===========================================================================

Falling edges of ``i_ecg_drdy_n`` count from the edge at which CS_N rises at
the end of START until ENABLE is cleared. Earlier and later edges are ignored,
and after reset the line must be sampled high before a falling edge counts.
An arrival edge less than four clocks before the edge that completes the write
clearing ENABLE may be ignored.

Sample timing
~~~~~~~~~~~~~

Samples are indexed from 0 at each enable. The arrival edge of a sample is
the first edge at which ``i_ecg_drdy_n`` is sampled low after having been
sampled high, and its arrival time is the local time L at that edge. The
synchronizer's delay is removed, so the arrival time is exact to the clock.

A falling edge of ``i_ecg_drdy_n`` while a DATA frame is in progress is an
overrun. That sample is not read and is counted as OVERRUN. A sample that is
not announced within 1.5 fitted periods of the previous expected arrival is
missing, and is counted as MISSING. An overrun or missing sample still takes
its index, so the indices follow the ADC's own sample clock. Such a sample
reaches the detector with the previous value and a missing flag, and its
arrival is not used by the clock fit. Missing samples are detected once the
first fit line after an enable has reached the front end, and detection goes
on when the fit window runs empty in a gap, so that the indices keep
following the ADC's clock.

An arrival edge after that of the sample being read and three or more clocks
before the CS_N rise that ends its DATA frame is an overrun. A later arrival
edge starts the next DATA frame.

The deadline rule is exact in arrival times. After every timed sample that
has a fit, the clock fit reports its line to the front end: the index n, the
fitted time Y_n in scanner LSBs with 16 fraction bits, and the fitted period
P. The deadline of index k is

``D_k = floor((Y_n + (k - n) * P + floor(P / 2)) / 2^16)``,

which is 1.5 fitted periods after the expected arrival of index k - 1. Index
k is taken by the first arrival whose time is at or before D_k. If local time
passes D_k without one, index k is missing, and the missing sample carries D_k
in place of an arrival time. The front end uses a line from at most 20 clocks
after the clock fit reports it, and keeps the latest line until the next
enable. A sample that
the ADC leaves out before the first line has reached the front end is not
detected, so the later samples take one index less.

SAMPLES counts DATA frames read, and SAMPLES, MISSING and OVERRUN count when
the sample leaves the front end. The counters are cleared only by reset.

Clock fit
~~~~~~~~~

The clock fit is the linear-regression estimate of the offset between two
free-running clocks ("Implementação de Métodos de Sincronismo em FPGA para DSL
de Quarta Geração", section 3.2.6.3), applied to the ADC's sample clock and
scanner time. Over the last FIT_WINDOW = 4,096
samples that have an arrival time, it fits arrival time against sample index
by least squares, with exact integer sums that are updated by adding the
newest sample and removing the oldest. Each sample leaves with its fitted
time, the fit line evaluated at its index, in scanner LSBs. The fit is valid
from the second timed sample on, and the first sample leaves with its own
arrival time. The fitted period is the slope in scanner LSBs per sample with
16 fraction bits.

The window of a sample with index k holds the timed samples at or before k
whose index is above k - FIT_SPAN, FIT_SPAN = 8,192, and at most the latest
FIT_WINDOW of them. A timed sample therefore leaves the window when 4,096
newer ones have arrived or when the index has moved 8,192 past it, whichever
comes first, and a gap of more than 8,192 indices empties the window. The span
limit bounds the integer widths. The arrival times are unwrapped across the
2^48 wrap, so successive timed samples must be less than 2^47 LSBs apart.

With N samples in the window, indices x_i and unwrapped arrival times y_i, and
the newest timed sample n with arrival y_n:

``Dxx = N sum(x_i^2) - (sum x_i)^2`` and ``Dxy = N sum(x_i y_i) - sum(x_i) sum(y_i)``

``P = floor((2^17 Dxy + Dxx) / (2 Dxx))``

``A = 2^16 sum(y_i - y_n) - P sum(x_i - n)``

``Y_n = 2^16 y_n + floor((2 A + N) / (2 N))``

P is the slope rounded half up to 16 fraction bits, and Y_n the fitted time at
index n in the same format, kept modulo 2^64. A negative Dxy gives P = 0 and P
saturates at 2^48 - 1. These values are exact while Dxy is below 2^77, which
holds for every period below 2^29 LSBs (a sample rate above 466 SPS), and while
``|A|`` is below 2^70, which holds while Y_n is within 2^54 / N LSBs of
2^16 y_n.

.. table:: Fitted time and period of a sample with index k

   ============================== ============================================ =========
   Sample                         Stamp                                        Period
   ============================== ============================================ =========
   Timed, N >= 2                  ``floor((Y_k + 2^15) / 2^16)``               P
   Timed, N = 1                   Its arrival time                             0
   Untimed, after the first fit   ``floor((Y_n + (k - n) P + 2^15) / 2^16)``   P of n
                                  with the line of the latest timed sample n
                                  that had a fit
   Untimed, before the first fit  Its arrival time (D_k if missing)            0
   ============================== ============================================ =========

Stamps are modulo 2^48. While the window fills after an enable, N is the
number of timed samples so far and the same rules apply.

The fit of a timed sample includes the sample itself, and an untimed sample
follows the fit of the latest timed sample before it. ECG_STATUS.FIT_VALID
shows whether the window of the latest sample to leave the clock fit held two
or more samples. FIT_PERIOD, FIT_TIME and FIT_INDEX give the period, stamp and
index of that sample. Setting ENABLE clears FIT_PERIOD, FIT_TIME, FIT_INDEX
and FIT_VALID until the first sample of the new session leaves the clock fit.

Against the real-valued least-squares line of the window of n, the stamp of
index k is off by at most ``1/2 + (|xm - n| + 1 + (k - n)) / 2^17`` LSBs, where
xm is the mean index of the window. This is 0.5625 + (k - n) / 2^17 LSBs in the
worst case and about 0.516 LSBs for a full window without gaps. The measured
worst case over 12,000 samples is 0.513 LSBs (``make test-one T=ecg_fit``),
and 0.528 LSBs with one sample in three (``make test-one T=ecg_sparse``).

Samples leave the clock fit at least 128 clocks apart, each at most 600
clocks after it left the front end (550 clocks measured, ``make test-one
T=ecg_fit``). The line of a timed sample is reported before the sample
leaves.

Lead-off
~~~~~~~~

A sample is at a rail when its value is at least ``2^23 - 1 - LEADOFF_LEVEL``
or at most ``-2^23 + LEADOFF_LEVEL``. LEADOFF_TIME consecutive samples at a
rail put the lead off, and t_L is the fitted time of the last of them.
LEADOFF_RECOVER consecutive samples off the rails then bring it back. Missing
samples neither count nor break a run. Each lead-off sets the LEAD_OFF
interrupt status and is counted as LEADOFF, and ECG_STATUS.LEAD_OFF shows the
state. It changes as the sample that sets or clears it leaves the front end,
a few samples before FIT_INDEX shows that sample. While the lead is off the
detector reports no R-wave.

The runs count timed samples with the active settings of each sample, and
overrun samples count as missing. The lead goes off at the timed sample that
brings its rail run to LEADOFF_TIME and comes back at the one that brings its
off-rail run to LEADOFF_RECOVER, and both runs restart at each change. The
lead-off flag of a sample is the state after it, so the detector takes t_L
from the stamp of the first sample with the flag set. Lead-off changes
neither the indices nor the fit.

Rates and reset
~~~~~~~~~~~~~~~

The path accepts a sample every 128 clocks or slower, from the SPI pins to the
beat classifier, which lets tests compress ECG time. Clearing ENABLE stops the
path after the STOP frame, and setting it again restarts the indices, the
fit, the lead-off state and the detector. Reset does the same and leaves the
SPI outputs idle.

The rate holds when the sample period is at least 50 SPI_DIV + 1 clocks,
otherwise samples are lost as overruns. Clearing ENABLE lets
a DATA frame in progress end and its sample leave, and stops the missing
deadlines at once. ECG_STATUS.IDLE is set once STOP has ended and CS_N has been
high for SPI_DIV + 1 clocks. Setting ENABLE drops the samples still in the
clock fit, and the fit line with them. The SPI outputs are idle from the first
clock of reset, and no frame starts before ENABLE is set.

R-wave detection
----------------

The detector filters the samples, correlates them with a template of the QRS
complex, and reports each R peak on scanner time. The metric is the
normalized cross-correlation detector ("Implementação de Métodos de
Sincronismo em FPGA para DSL de Quarta Geração", section 3.2.5.2), ``(sum x t)^2 / (sum x^2 * sum t^2)`` over 64 taps at 500 Hz, which
lies between zero and one under any attenuation. It is compared with the
threshold by cross-multiplication, so no division is made per sample. The
template is learned from the first eight beats accepted by a bootstrap
amplitude detector. The R time is the fitted scanner time of the peak after
parabolic refinement on the full-rate signal and removal of the filters'
constant group delay.

Every sample, missing or not, passes the filters once, and sample indices
count from 0 at each enable. The R-wave is taken as the positive peak of the
lead, so a lead with an inverted QRS must be reversed at the electrodes.

A sample at a rail (as judged for lead-off) enters the filters as the last
sample that was not at a rail, or as zero when there was none since the
enable. The filters then see the lead hold its value instead of a step of
several hundred times the R-wave, so the beat before a lead-off can still be
judged.

Filters
~~~~~~~

.. table:: Filter stages

   ============== ========== ================================================ ===========
   Stage          Rate       Definition                                       Delay
   ============== ========== ================================================ ===========
   Spike removal  2 kSPS     Median of the last nine values, so a pacing      4 samples
                             pulse of up to four samples is removed
   Anti-alias     2 kSPS     33-tap FIR ``AA_COEF``, gain 1 at DC, 0 to 80 Hz 16 samples
                             within 2.6 %, at least 57 dB down from 250 Hz
   Hum sums       2 kSPS     Running sum of 40 anti-alias outputs, then       35.5 samples
                             running sum of 33 of those sums. Gain 1320,
                             zeros at 50 Hz and its harmonics, 56 dB down at
                             60 Hz and 58 dB at 120 Hz
   Decimation     to 500 Hz  Anti-alias outputs of samples 3, 7, 11 and so on
   Band-pass      500 Hz     59-tap FIR ``BP_COEF``, taps summing to zero,    29 band
                             peak gain 1.02 at 25 Hz, 3 dB band 9.3 to        samples
                             32.6 Hz, 50 dB down below 0.5 Hz and 34 dB from
                             48 Hz up
   ============== ========== ================================================ ===========

The coefficients are 18-bit two's complement with 17 fraction bits, in
``rtl/rwave/pcp_rwave_coef_pkg.sv``, which ``dv/rwave/gen_rwave_coef.py``
writes from a SciPy design (remez for the anti-alias filter, firls for the
band-pass). Both filters are symmetric, so every delay is constant. A filter
sums its products exactly in 48 bits, adds 2^16, shifts right by 17
(arithmetic) and saturates to 24 bits. The hum sums are exact. The filter
history is zero after each enable.

.. table:: Fields of ``ecg_filtered_t``

   ============ ======== =============================================================
   Field        Width    Content
   ============ ======== =============================================================
   full         35       Hum sums of the sample's anti-alias output, signed
   band         24       Band-pass output, signed; new when band_valid is set
   band_valid   1        Set on samples 3, 7, 11 and so on
   sample       -        The timed sample that the record belongs to
   ============ ======== =============================================================

Against SciPy (``scipy.signal.medfilt`` and ``lfilter`` with the same
coefficients in double precision, saturated where the design saturates), full
is within 660 and band within 1.30 of the reference. The filter takes at most
110 clocks per sample.

Template and bootstrap
~~~~~~~~~~~~~~~~~~~~~~

Detection waits 640 samples after the enable, after the last sample at a rail
(as judged for lead-off) and while the lead is off, so that the filters and
the correlation window hold clean data. Then, during a learning span of 150
band samples, the bootstrap detector records the largest positive value A of
the band-passed signal z, starting from A = 3,000 (0.3 mV at the ADC's
0.1 uV LSB), so that a span that holds no R-wave leaves A above the P waves
and the noise. It then declares peaks by the rules below, with
z as the value and with ``z * 256 >= LEARN_THRESHOLD * A`` as the condition
for a candidate. A is updated with each declared peak a as
``A = A - A / 4 + a / 4`` (integer shifts), and after the learning span it
is also raised to any larger z of a judged sample, so that a rise in
amplitude is followed at the first beat. The first candidate after the
learning span is opened only once a sample has failed the condition, so that
a beat under way at the end of the span is not taken past its peak.

The first R-wave that can be reported after the enable is therefore one whose
R peak lies at least 1,012 samples (0.506 s at 2 kSPS) after the enable, plus
the rise of its own QRS. After a lead-off the detector needs no time of its
own beyond LEADOFF_RECOVER (see Lead-off below).

Every beat that the bootstrap detector declares is reported and accepted:
it met the amplitude condition, lay outside the refractory period of the
previous R-wave, and was declared while the lead was on and no rail sample
was within the last 640 samples. The template is the sum of the band-passed
windows of the first eight accepted beats, 64 band samples each with the
peak at tap 40, scaled by a right shift so that every tap fits 16 bits.
ECG_STATUS.TEMPLATE is set when the template is complete, and the
correlation detector takes over.

Correlation
~~~~~~~~~~~

For each band sample, the cross sum C of the last 64 band samples with the
template, the energy E of those samples and the template energy T are exact
integers (46, 54 and 38 bits). E is kept by adding the square of the newest
sample and subtracting that of the sample that leaves. A sample is above the
threshold when C > 0, ``C^2 >= theta * E * T`` with
``theta = max(DETECT_THRESHOLD, DETECT_ADAPT * P / 256) / 2^16``, and either
the sample passes the gates ``E * 64 >= R`` and ``z * 8 >= A`` (z is the band
value at the template's peak tap) or its metric is strong,
``C^2 >= 0.875 * E * T``. A strong metric needs no gate because the metric
does not depend on the amplitude, so the first beat after a fall in amplitude
is taken at once. In the model runs used for tuning, P waves reached a metric
of 0.70 and no sample away from a beat passed 0.76. The products are formed
from 24-bit mantissas with exponents, so a metric within a relative 10^-5 of
theta or of 0.875 may be judged either way. P, the recent peak metric, is set
to 65535 when the template is complete and is updated with the metric M of
each peak that the correlation declares as ``P = P - P / 8 + M / 8``, with
``M = floor(2^16 * C^2 / (E * T))`` from the divider, saturated to 65535. R,
the energy reference, is the energy at the first declared peak and is then
updated with each declared peak's energy e as ``R = R - R / 4 + e / 4``.

A tall beat of another shape (an ectopic beat) is still taken on its band
value alone, a condition that stays active beside the correlation. The
candidate R must meet ``z * 2 >= A`` when it lies at least
``2 * REFRACTORY * 2^16`` after the last reported R time, and
``z * 4 >= 3 * A`` when it lies closer, so that the T-wave of the first beat
after a rise in amplitude is not taken on the old A. A candidate taken on the
metric replaces one taken on amplitude, and A follows every declared peak.

When 500 band samples pass without a declared peak, R and A are halved, so
that the gates follow a fall in amplitude for beats whose metric is not
strong. The gates keep P waves out, whose band value is about a twentieth of
the R-wave's.

Peak search and refractory period
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidate R of band sample d is the band sample 23 earlier, the one that
sits at the template's peak tap. A new candidate is opened by a sample that
is above the threshold and whose candidate R is at least
``REFRACTORY * 2^16`` after the last reported R time, where the candidate's
time is its fitted time less the filter delays (228 samples before the band
record). A candidate R less than ``2 * REFRACTORY * 2^16`` after the last
reported R time must also meet the amplitude condition (the bootstrap's, or
``z * 4 >= 3 * A`` once the template is complete), so that a tall T-wave that
correlates with the template is not taken. A later sample replaces the
candidate when it is better (a larger metric, compared by
cross-multiplication, or a larger z while the bootstrap rules). The candidate is declared when eight band samples have passed
without a replacement.

Refinement and R time
~~~~~~~~~~~~~~~~~~~~~

At the declaration, the hum sums h of the eleven samples 200 to 210 samples
before the declaring band record hold the candidate's peak near their middle.
Baseline wander is taken out by a line through the hum sums 13 and 397
samples before that record, 192 samples either side of the window's middle.
Entry i (i samples older than entry 0) becomes
``floor((384 * h_i + i * (h_13 - h_397)) / 4096)``, which is the entry less
that line, scaled. The largest of entries 1 to 9 (the first one on a tie) and
its two neighbours fit a parabola, whose vertex offset
``(newer - older) / (2 * (2 * peak - newer - older))`` is divided by
``pcp_divider`` to 10 fraction bits and limited to half a sample. With the
declaring sample's fitted time s and period p, the R time is
``t_R = s - round(L * p / 2^26)``, where ``L = 1024 * (255.5 + j) - offset``
in units of 2^-10 samples is the lag of the vertex behind the declaring
sample, j the index of the largest entry, and 255.5 samples the lag of entry
0 with the filter delays removed. The fit is linear in the index, so this is
the fitted time of the refined peak on the declaring sample's fit.

Latency
~~~~~~~

An R-wave leaves the detector at most 265 sample periods plus 256 clocks
after its R time, which is 132.5 ms at 2 kSPS. With the R time within 1 ms
of the true peak, the latency from the true peak is at most 133.5 ms plus
the front end's own delay, inside the budget of 160 ms. DETECT_LATENCY must
be at least 267 sample periods and 512 clocks (509,293 coarse units at
2 kSPS), so the smallest legal GATE_DELAY with the ECG source is 509,294
coarse units (133.5 ms). The default DETECT_LATENCY of 160 ms and
GATE_DELAY of 200 ms are legal.

Detection performance
~~~~~~~~~~~~~~~~~~~~~

Sensitivity and positive predictivity are scored by matching each reported
R-wave to the true beat whose R peak lies within 75 ms of its R time, each
true beat at most once. An unmatched report is a false detection and an
unmatched true beat a miss. Beats whose R peak lies between the first rail
sample of a lead-off and LEADOFF_RECOVER samples after its last rail sample
are not scored, and a report timed in that stretch counts as false. The R
time error of a matched beat is its R time less the true peak time, the time
of the largest value of the beat without noise or wander.

Lead-off
~~~~~~~~

The first sample whose lead-off flag is set raises ``o_leadoff_valid`` with
t_L, that sample's fitted time. The candidate and any R-wave being refined
are dropped, and no R-wave is reported while the lead is off. When the flag
clears, the detector counts RELEARN and goes on with the template, A, P and
R it had, as soon as 640 samples have passed since the last rail sample.
With LEADOFF_RECOVER of at least 640 this is the sample at which the flag
clears, and only candidates whose R time is not earlier than that sample's
fitted time are taken. A rail sample without lead-off only holds detection
for 640 samples.

Because the filters hold the last value off the rails, band samples go on
being judged for the 260 samples that start with the first rail sample of a
run, so that a candidate whose R lies before the rail can be declared. The
beat is reported when it is declared and refined before the lead-off flag is
set. At a sample every 128 clocks this holds when its R peak lies at least
``266 - LEADOFF_TIME`` samples before the first rail sample (33 ms at the
reset value of 200).

.. table:: Detector settings and outputs

   =================== ==================================================================
   Name                Use
   =================== ==================================================================
   REFRACTORY          Least spacing of a new candidate from the last reported R time
   DETECT_THRESHOLD    Lowest threshold of the metric
   DETECT_ADAPT        Threshold as a fraction of the recent peak metric P
   LEARN_THRESHOLD     Amplitude condition of the bootstrap and of tall beats
   LEADOFF_LEVEL       Rail test that holds detection
   RWAVES              R-waves reported
   RELEARN             Recoveries from lead-off
   ECG_STATUS.TEMPLATE Template complete
   =================== ==================================================================


Beats and gates
---------------

R-wave times
~~~~~~~~~~~~

With BEAT_SOURCE = 0 (active setting) the R-waves come from ``i_rtrig``.
An input that is high when reset ends gives no R-wave until it has been low. If the input is first
sampled high at edge k after having been sampled low at edge k-1, the R-wave
time is ``t_R = L(k + 2) - TRIGGER_LATENCY * 2^16``. The input must stay high
and low for at least 4 clocks each. The miss decision waits for DETECT_LATENCY
with either source, so with BEAT_SOURCE = 0 DETECT_LATENCY must be larger than
TRIGGER_LATENCY.

With BEAT_SOURCE = 1 the R-waves come from the R-wave detector (see ECG
acquisition and R-wave detection), whose R time estimates the true R peak on
scanner time. Each R-wave reaches the beat classifier at most DETECT_LATENCY
after its time, and GATE_DELAY must be larger than DETECT_LATENCY.

Both sources pass the same refractory rule. An R-wave is ignored and counted
as REFRACTORY when its time is less than ``REFRACTORY * 2^16`` after the last
R-wave that the classifier took, or is not after it at all, or when it reaches
the classifier fewer than RR_SETTLE = 512 clocks after it. An R-wave timed at
or before the last one taken is therefore inside the refractory period (after
a switch of BEAT_SOURCE, the detector's R-wave of the heartbeat whose trigger
R-wave was taken can be timed a few milliseconds before it). Both rules use the active REFRACTORY and are
measured from the last R-wave taken, not from one ignored. The active source
is read when an R-wave arrives, and an R-wave of the other source is ignored
without a count.

Beat classification
~~~~~~~~~~~~~~~~~~~

Beats are numbered from 1 upward, one number per R-wave. R-wave n starts beat
n at ``X_n = t_Rn + GATE_DELAY * 2^16``, or at X_{n-1} if that is later, so a
beat start never moves before the previous one.

R-wave n closes the open beat n-1, if any, with a verdict. Its RR interval is
``(t_Rn - t_R(n-1)) >> 16``, saturated to 24 bits. The beat is accepted when
``B_LOW <= RR <= B_HIGH`` and rejected otherwise. In fixed band mode
(BAND_MODE = 0), and in adaptive mode while the RR history holds fewer than
RR_ADAPT_MIN = 16 intervals, the band is ``[RR_LOW, RR_HIGH]``.

Adaptive band. The classifier keeps a history of the last RR_HISTORY = 128
intervals and their histogram of RR_BINS = 256 bins. An interval of RR coarse
units falls in bin ``min(255, floor(RR / 30518))`` (30,518 coarse units are
8.000 ms). The interval of a verdict enters the history when both of its
R-waves came from the same source. An interval that spans a missed beat or a
lead-off never enters, because no verdict with an RR is given across them, and
one that spans a change of source is classified but does not enter. When the
history is full the oldest interval leaves it. With n intervals held, the
median bin is the smallest b for which the intervals in bins 0 to b number at
least ``floor((n + 1) / 2)``, and the median is ``M = b * 30518 + 15259``
coarse units. With BELOW and ABOVE the two fields of BAND_PERCENT (ABOVE = 0
stands for BELOW), the adaptive band is
``B_LOW = floor(M * (100 - BELOW) / 100)`` and
``B_HIGH = floor(M * (100 + ABOVE) / 100)``. R-wave n is classified with the
band of the history as it stood before its own interval entered, and its
interval then enters. The gate reciprocal of the beat that R-wave n starts
(see Gates) takes BAND_MODE and RR_NOMINAL from the settings of that beat, and
its expected RR is M when those settings are in adaptive mode with at least
RR_ADAPT_MIN intervals held. Reset empties the history. A commit does not
change it.

Each beat keeps the MISSED_LIMIT and DETECT_LATENCY in force when it starts.
If no R-wave follows R-wave n within ``MISSED_LIMIT * 2^16`` of t_Rn, beat n
is closed as missed at event time ``M_n = X_n + MISSED_LIMIT * 2^16``. The
miss is decided once local time reaches
``t_Rn + (MISSED_LIMIT + DETECT_LATENCY) * 2^16``, so an R-wave detected late
is not taken for a miss. An R-wave later than the limit closes the open beat
as missed first, and then starts its own beat without a verdict. From the
decision of a miss, even while its close is keyed later, and before the first
R-wave, no beat is open. A beat start is never placed
before the previous beat start or the previous missed-beat or lead-off close.

Lead-off. With BEAT_SOURCE = 1, a lead-off reported by the ECG front end at
time t_L (see ECG acquisition) closes the open beat n with the LEAD_OFF
verdict at event time ``max(t_L + GATE_DELAY * 2^16, X_n)``, with the
GATE_DELAY of beat n. Its VERDICT word carries RR 0, no RWAVE word is written,
and it counts as LEADOFF. No beat is open until the first R-wave after the
lead recovers, which starts a beat without a verdict. A lead-off while no beat
is open writes nothing. A lead-off is ignored while BEAT_SOURCE = 0.

Gates
~~~~~

The gate count G and the gate reciprocal of beat n are fixed when it starts:
``R_n = floor(G * 2^40 / E)``, where the expected RR E is RR_NOMINAL in fixed
band mode and while the adaptive band is not yet in force, and otherwise the
median M used to classify R-wave n. A coincidence with key k belongs to the
beat n whose interval contains k, where beat n runs from X_n up to the next
beat start or miss close. Its gate is computed from ``d = (k - X_n) >> 16``
(saturated to 24 bits) as ``g = (d * R_n) >> 40``. When g is G or more, or d
saturated, the coincidence gets the overtime code 62. A coincidence in no beat
gets the no-beat code 63 and beat number 0.

The gate tagger adds each coincidence of a beat to the accepted or rejected
total of its gate and type, by the verdict that closes the beat. That verdict
is carried by the next record that reaches the tagger's queue. Missed and
lead-off verdicts, and a closing R-wave without a verdict, count as rejected.
The counts reach the totals after that record has reached the tagger, at a
clock that depends on timing. Overtime and no-beat coincidences count only in
OVERTIME_* and NOBEAT_*.

Stream placement of beat records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A beat record (an R-wave with its verdict, or a missed or lead-off close)
with start X is inserted immediately before the first item that is either a
coincidence with key at or after X or a time mark whose bound is after X,
unless it waits for a flagged time mark (below).
The bound of a time mark is its time M, so an unflagged mark at X comes
before the record. The bound of a flagged time mark is ``M - 2048``, because
the new-epoch coincidences that follow it (step 3 under Output order of the
coincidence unit) have an opener with raw timestamp at or after M and a
calibration offset of at least -2048, so they are keyed at or after
``M - 2048``. Stale and recovery markers and loss reports never move a record.
A recovery marker's rejoin time can lie far after coincidences that follow
it, and a stale marker or a loss report can be followed by new-epoch
coincidences of a flagged mark keyed before the marker's frontier or the
mark's time. Records therefore wait in the
tagger's queue while the merge output waits on a live sector.

Within an epoch, coincidences follow the merge order of their anchors, so
their keys never decrease, and every time mark comes after the coincidences
keyed before it. Every coincidence that follows a record placed by this rule
is therefore keyed at or after the record's start.

Records at a flagged time mark. Next to a flagged time mark M the two epochs
meet: old-epoch coincidences that precede the mark are keyed up to
``D + W + 2047`` LSBs after M, with the D and W of the old epoch (their
singles are raw before M, except in a sector that set LATE_COMMIT), and the
new-epoch coincidences that follow it are keyed from ``M - 2048``. So from the
clock at which the gate tagger has the time T of a time-mark class commit (at
most 22 clocks after the request) until the flagged mark at T has passed it, a
record that starts after ``T - 2048`` waits in the tagger's queue, and so do
the records behind it. Such a record moves no item, whether or not it is
late, and no time mark makes it due. A coincidence that passes meanwhile and
is keyed at or after the start of a waiting record belongs to the region of
the newest waiting record that starts at or before its key, and gets its beat
and gate from it as stated under Gates. Such a coincidence precedes the
flagged mark, and so precedes the RWAVE word of its beat, the VERDICT word of a
close whose gap holds it and the R-wave class epoch marker of a commit that
the record carries, whose gate count and reciprocal it already takes. After
the flagged mark, its epoch marker, the R-wave class epoch marker of a commit
applied at that mark and the loss report of dropped records, the waiting
records are placed by the rule above among the items that come after the
mark. After a flagged mark, items of either epoch leave the coincidence unit
in the merge order of their anchors, so their keys never decrease.

No record that starts after ``T - 2048`` is therefore placed ahead of the mark
unless it was placed before the tagger had T, and every new-epoch coincidence
is keyed at or after the start of every other record placed ahead of it. A
record placed before the tagger has T can start after ``T - 2048`` only when
a coincidence keyed after ``T - 2048`` has passed the tagger by then. Its
opener has a raw timestamp after ``T - 4096`` and was accepted at a link
before the request, so this takes sector times running at least
``COMMIT_GUARD - 4096`` LSBs ahead of local time. A new-epoch coincidence
keyed before the start of such a record gets its beat only while at most
eight of them start after ``T - 2048``, and otherwise gets the no-beat code.

The gate tagger takes a flagged time mark into its input queue only after
the order stage has taken the previous flagged mark, so the tagger has each
T before the next flagged mark can leave the coincidence unit.

A record is late when a coincidence keyed at or after its start, or a time
mark whose bound is after its start, has passed the tagger without it. For a
record that starts after ``T - 2048`` and reaches the tagger's queue while the
flagged mark at T is awaited, that means a coincidence that passed before it
reached the queue, also after the mark has passed. For any other record it
means one that passed before the record reached the head of the queue. A late
record carries the late flag in its R-wave word and counts as LATE_RWAVE. It
is inserted at once when it is late by a time mark or by a coincidence that
passed after the last flagged mark, of either epoch. Any other late record is
placed by the rules above. A missed-beat or lead-off close that arrives late
is placed as a late R-wave is, without a flag or a count. A missed close can arrive late when
watermarks take the frontier past the next mark before local time reaches the
miss decision, because the decision waits for DETECT_LATENCY.

The tagger queues up to 8 beat records, and the last entry is kept for a
record that carries an R-wave class commit. Any other record that finds 7
records queued is dropped and counted as RWAVE_DROPPED, and reported as a loss
after the next time mark. A dropped record opens no region, so the region
before it runs on to the start of the next record that is queued. That
region's counts move into the totals of the verdict that this record carries,
or into the rejected totals when it carries none. A record that carries a commit is never dropped,
because an R-wave class commit is applied only at a beat boundary whose record
finds room in the queue. Otherwise the record goes without the commit and the
commit stays pending. It then applies at the next R-wave, or, with no beat
open, at the next time mark after the one that found no room, or at the first
time mark at least COMMIT_GUARD after the local time of a missed-beat or
lead-off close that found no room.

When a time-mark commit, a time mark and an R-wave fall on the same event time,
the list-mode order is: time mark, its epoch marker, R-wave, verdict, R-wave
class epoch marker, with loss reports and coincidences keyed before that time
possibly between them.

List-mode
---------

Every item becomes one or more 64-bit words. Bits [63:60] hold the word type.
Reserved fields are zero.

.. table:: Word types

   ===== ============= ===========================================================
   Type  Name          Fields
   ===== ============= ===========================================================
   0     NULL          All zero. Fill word, written only to pad a flushed beat
                       or ahead of a DMA loss marker
   1     PROMPT        [59:45] crystal A, [44:30] crystal B, [29:17] TOF,
                       [16:11] gate, [10:0] beat number modulo 2^11
   2     DELAYED       As PROMPT
   3     TIME_MARK     [48] commit flag, [47:0] mark time
   4     RWAVE         [59] late, [58:48] beat number modulo 2^11, [47:0] t_R
   5     VERDICT       [59:58] verdict (0 accepted, 1 rejected, 2 missed,
                       3 lead-off), [57:34] RR (coarse, 0 for a miss),
                       [31:0] number of the beat it closes
   6     EPOCH         [59:58] class (1 time mark, 2 R-wave), [31:0] new epoch
   7     EPOCH_COUNTS  [59:30] prompts, [29:0] delayeds of the epoch just closed,
                       each modulo 2^30; always directly after its EPOCH word
   8     STALE         [59:56] sector, [47:0] frontier
   9     RECOVER       [59:56] sector, [47:0] rejoin time
   10    LOSS          [59:56] cause, [55:52] sector, [31:0] count
   ===== ============= ===========================================================

.. table:: Loss causes

   ===== ============= ========================================================
   Code  Cause         Source
   ===== ============= ========================================================
   0     INVALID_ID    Ingress, reserved beat kind or crystal ID out of range
   1     RANGE         Ingress, timestamp out of range
   2     LATE          Ingress, disorder bound exceeded
   3     STALE_LATE    Ingress, at or before the rejoin time
   4     WINDOW_FULL   Coincidence, single with 8 earlier partners or full window
   5     DELAY_FULL    Coincidence, delay line full or window beyond 8
   6     HOLD_CLOSED   Coincidence, old-epoch delayed window closed early
   7     RWAVE_QUEUE   Gate tagger, beat record dropped
   8     DMA_PROMPT    DMA writer, prompts dropped
   9     DMA_DELAYED   DMA writer, delayeds dropped
   10    DMA_OTHER     DMA writer, other words dropped after a write error
   ===== ============= ========================================================

The sector field is zero for causes that are not per sector. A DMA loss
marker is always the three words of causes 8, 9 and 10 in that order.

The epoch counter starts at 0 after reset and counts every applied commit of
either class. An epoch is the stretch of the list-mode between two epoch
markers. Each EPOCH_COUNTS word carries the number of PROMPT and DELAYED
words that the formatter produced in the epoch that the marker closes,
including words that the DMA writer later dropped.

The positions of STALE, RECOVER and LOSS words and of NULL fill depend on
clock timing. So does whether a beat record finds the gate tagger's queue
full, and so do the counts of an R-wave class EPOCH_COUNTS word whose record
reaches the tagger late and is inserted at once, the beat and gate fields of
coincidences that pass the tagger before a late record, and the placement of
records placed before the tagger has the time of a time-mark commit (see
Stream placement of beat records).
Every other word, and its position relative to the other words of that kind,
follows from the inputs by the rules of this document.

Host memory ring
----------------

The DMA writer writes the words in stream order into a ring at RING_BASE of
RING_SIZE bytes. Both are multiples of 256 and are written only while the
writer is disabled. Setting ENABLE starts the writer at ring offset 0 and sets
WR_PTR to 0. The host must set RD_PTR to 0 before it.

Two words form one 16-byte beat, the earlier word in bits [63:0]. A burst holds
1 to 16 beats and never crosses a 256-byte boundary of the ring offset, so it
never crosses a 4 KB boundary or the ring end. Up to MAX_OUTSTANDING = 8 bursts
may await their write response. WR_PTR, the ring offset of the first
unacknowledged byte, advances in issue order when a burst's OKAY response
returns. The host reads words from RD_PTR up to WR_PTR and then writes RD_PTR.
The fill level is ``(WR_PTR - RD_PTR) mod RING_SIZE``. RD_PTR must be below
RING_SIZE while ENABLE is set. While it is not, FILL and the WATERMARK status
are free.

When no word enters the buffer for FLUSH_TIMEOUT clocks (a dropped word does
not count as entering), the buffered words are written
as a burst, with a NULL word added to complete an odd beat. The following
burst then ends at the next 256-byte boundary, so later bursts are aligned
again.

The writer reserves ring space for every word it accepts. With U the fill
level plus the bytes accepted but not yet acknowledged, the room is
``RING_SIZE - 16 - U``. A PROMPT or DELAYED word is accepted when the room is
at least 8 plus RING_RESERVE (512 bytes); otherwise it is dropped and counted
by type. Every other word is never dropped for lack of room: it waits until
the room is at least 8, and the stream stalls meanwhile. After one or more
drops, a DMA loss marker with the counts is written before the next accepted
word. A marker carries the drops counted since the drops carried by the
previous marker, and the counts of a marker lost in a failed burst are carried
by the next one, so the markers that reach memory add up to DROP_PROMPTS,
DROP_DELAYEDS and DROP_OTHER.

The three words of a DMA loss marker are written in one burst, so a marker
reaches memory whole or not at all. A marker that would cross a 256-byte
boundary of the ring offset (one that would start in the last 16 bytes before
it) is preceded by NULL words up to the boundary. These NULL words take ring
room and wait for it as other words do. A flush that falls due between the
first and the last word of a marker waits for its last word.

An error response stops the issue of bursts and sets the sticky ERROR status
and the DMA_ERROR interrupt. WR_PTR does not move past the failed burst. Every
word of the failed burst and of every burst or buffer content after it is
counted as lost by type (NULL fill is not counted), and from then on, while
ENABLE is set, every arriving word is dropped and counted instead of stalling
the stream. A burst
whose address was already issued is completed on the bus, and its words are
counted when its response returns. RESTART is remembered while ERROR is set
and is ignored otherwise. Once the last outstanding response has returned it
clears ERROR within 8 clocks and resumes writing at WR_PTR, starting with a DMA
loss marker.
ERROR is cleared only by RESTART, also when RESTART is written while ENABLE is
clear, once the outstanding responses are back. ERROR stays set across a new
ENABLE until RESTART. A loss marker that is itself lost in a failed burst, or
cut by an error response after its first words were taken, is counted as
three other words. The marker written at a restart can therefore directly
follow a marker that reached memory.

The WATERMARK interrupt status is set on every clock at which the fill level
is at or above WATERMARK (a value of 0 disables it).

While ENABLE is clear the writer accepts no words and the stream stalls,
whether or not ERROR is set.
Clearing ENABLE stops intake, flushes the words already taken and lets the
outstanding bursts complete, after which DMA_STATUS.IDLE reads 1. Setting
ENABLE again starts at offset 0 once the writer is idle.

Commits and epochs
------------------

Every acquisition setting has a shadow register written by the host and an
active copy used by the hardware. Writing the COMMIT register requests a
commit of one or both classes.

.. table:: Commit classes

   ========== ================================================ ================================
   Class      Settings                                         Applied
   ========== ================================================ ================================
   Time mark  WINDOW, DELAY, POLICY, ENERGY_WINDOW,            at time mark T
              STALE_TIMEOUT, TS_RANGE, CAL_CTRL, FOV_MASK
   R-wave     BEAT_SOURCE, TRIGGER_LATENCY, GATE_DELAY,        at the next beat boundary
              GATE_COUNT, BAND_MODE, RR_LOW, RR_HIGH,
              RR_NOMINAL, MISSED_LIMIT, DETECT_LATENCY,
              BAND_PERCENT, REFRACTORY, DETECT_THRESHOLD,
              DETECT_ADAPT, LEARN_THRESHOLD, LEADOFF_LEVEL,
              LEADOFF_TIME, LEADOFF_RECOVER
   ========== ================================================ ================================

The request is taken at the edge n that completes the COMMIT write. If either
requested class is already pending, the whole write is refused with PSLVERR
and sets COMMIT_REFUSED. Otherwise the shadow values of each requested class
are copied into its pending bank at once and the class becomes pending. While
a class is pending, writes to its shadow registers are refused with PSLVERR
and change nothing. Crystal-table accesses are refused the same way while the
time-mark class is pending.

Time-mark class. T is the first mark M_k for which ``M_k - L(n)`` is at least
COMMIT_GUARD, and it can be read from COMMIT_TIME. Each single carries a
one-bit epoch tag. A single whose raw timestamp is at or after T gets the new
tag, and every other single the old one. A sector gives the old tag only until
the watermark and disorder terms of its horizon, or its rejoin time, are after
``T + 2048``. The terms counted for a single are those of every beat accepted
at least five clocks before it, whether or not the ingress has stalled since,
and a rejoin counts from the beat that rejoins. Forced releases are not
counted here, because the clock at which they happen depends on the merge.
Once the terms are past ``T + 2048`` no old-tag single can enter the sorter,
so every single gets the new tag, and a late single raw before T is checked
with the new range and energy window. The raw timestamp decides because the
calibration offset comes from the table bank that the tag selects. A single's
calibration, energy window and timestamp range follow its tag. The pairing
settings of a coincidence follow its opener's tag. The mark at T carries the
commit flag and the time-mark class epoch marker follows it in the list-mode.
An ingress that has already accepted a single with raw timestamp at or after T
when the request reaches it sets its bit in LATE_COMMIT and the LATE_COMMIT
interrupt. The class stays pending until the coincidence unit releases the
flagged mark. STALE_TIMEOUT switches to the new value when the class stops
pending. Because a stale sector's singles at or before the frontier are
dropped on rejoin, a stale sector never holds the class pending.

R-wave class. The commit applies at the next beat boundary: the next R-wave,
or a missed-beat or lead-off close, or, when no beat is open at the request, the first time
mark T at least COMMIT_GUARD after L(n), unless an R-wave comes first. An R-wave
that applies the commit is itself timed and classified with the old settings,
and closes the previous beat under the old band. The beat that it starts takes
its gate delay, gate count and reciprocal from the new settings. The R-wave
class epoch marker follows the R-wave and verdict words, or follows the time
mark T (and its own epoch marker, if any, but before the loss reports that follow
it) when no beat was open.

COMMIT_STATUS bit 1 clears at most RR_SETTLE clocks after the R-wave, close
or time mark that applies the commit reaches the beat classifier (a time mark
once local time reaches it), and shadow writes of the class are refused
until then.

Every applied commit increments the epoch counter by one and writes an epoch
marker. When both classes apply at the same time mark, the time-mark class
marker comes first.

Registers
---------

Registers are 32 bits wide at word addresses. Writes must use PSTRB all ones.
Bits outside a register's fields are ignored on a write and read as zero,
and FOV_MASK bits below the diagonal are dropped.
An access to an unmapped address, a write to a read-only register, a write
with other strobes, or a write of an illegal value is refused with PSLVERR
and changes nothing. A refused read returns 0. Register reads and writes
complete without wait states. A crystal-table read that is served takes one
wait state more than a write, as its data is registered before it is returned.
A counter read returns the value of the clock before the access completes, so
an increment in the same clock shows in the next read. Counters are 32 bits
and wrap.

.. table:: Control and status

   ======= ================= ==== =================== ===================================================
   Offset  Name              Type Reset               Description
   ======= ================= ==== =================== ===================================================
   0x000   ID                RO   0x50435031          Block identifier
   0x004   BUILD             RO   build               [4:0] N_SECTORS, [15:8] log2(N_CRYSTALS), [23:16] MAX_GATES
   0x010   TIME_STEP         RW   0x0F424000          Local time step per clock, 16.16; change only while idle
   0x014   LOCAL_TIME_LO     RO   0                   Local time [31:0]; a read latches [47:32] for LOCAL_TIME_HI
   0x018   LOCAL_TIME_HI     RO   0                   Latched local time [47:32]
   0x020   COMMIT            WO   0                   Bit 0 time-mark class, bit 1 R-wave class; reads 0
   0x024   COMMIT_STATUS     RO   0                   Bit 0 time-mark class pending, bit 1 R-wave class pending
   0x028   COMMIT_TIME_LO    RO   0                   T of the last time-mark commit [31:0]
   0x02C   COMMIT_TIME_HI    RO   0                   T [47:32]
   0x030   EPOCH             RO   0                   Epoch markers written so far, counted as the formatter writes each marker
   0x034   COMMIT_GUARD      RW   2500000             Guard between local time and T, scanner LSBs
   0x040   IRQ_STATUS        W1C  0                   Bit 0 WATERMARK, 1 DMA_ERROR, 2 LATE_COMMIT, 3 COMMIT_REFUSED, 4 TM_APPLIED, 5 R_APPLIED, 6 LEAD_OFF
   0x044   IRQ_ENABLE        RW   0                   Same bits
   0x048   LATE_COMMIT       W1C  0                   Bit s: sector s saw a raw time at or after T before the request
   ======= ================= ==== =================== ===================================================

.. table:: Time-mark class settings (shadow; the active copy reads at offset + 0x100, RO)

   ============= ================= ===================== ===========================================================
   Offset        Name              Reset                 Description
   ============= ================= ===================== ===========================================================
   0x100         WINDOW            1000                  W in scanner LSBs, 250 to 2000 (1 to 8 ns)
   0x104         DELAY             25000                 D in scanner LSBs, 8000 to 64000 (32 to 256 ns)
   0x108         POLICY            1                     0 DISCARD, 1 ALL, 2 BEST; 3 is illegal
   0x10C         ENERGY_WINDOW     0x0FFF0000            [11:0] ENERGY_LOW, [27:16] ENERGY_HIGH
   0x110         STALE_TIMEOUT     65536                 Clocks of TVALID silence before a sector is stale, at least 64
   0x114         TS_RANGE          0xFFFFFFFF            Timestamp range in units of 4096 LSBs
   0x118         CAL_CTRL          0                     Bit 0 CAL_ENABLE, bit 1 BANK
   0x140 + 4 i   FOV_MASK[i]       bits j > i set        Row i, i = 0 to 15; bit j passes sector pair (i, j) for j >= i
   ============= ================= ===================== ===========================================================

.. table:: R-wave class settings (shadow; the active copy reads at offset + 0x100, RO)

   ======= ================= =========== ==============================================================
   Offset  Name              Reset       Description
   ======= ================= =========== ==============================================================
   0x300   BEAT_SOURCE       0           0 external trigger, 1 ECG detector
   0x304   TRIGGER_LATENCY   0           Coarse units
   0x308   GATE_DELAY        762939      Coarse units (200 ms)
   0x30C   GATE_COUNT        8           1 to 32
   0x310   BAND_MODE         0           0 fixed, 1 adaptive
   0x314   RR_LOW            1525879     Coarse units (400 ms)
   0x318   RR_HIGH           5722046     Coarse units (1.5 s)
   0x31C   RR_NOMINAL        3814697     Expected RR for gate width, coarse units (1 s), at least 4096
   0x320   MISSED_LIMIT      7629395     Coarse units (2 s)
   0x324   DETECT_LATENCY    610352      Coarse units (160 ms)
   0x328   BAND_PERCENT      20          Adaptive band, [7:0] BELOW 1 to 100, [15:8] ABOVE 0 to 100 (0 takes BELOW)
   0x32C   REFRACTORY        762939      Coarse units (200 ms), at least 1
   0x330   DETECT_THRESHOLD  0x8000      Lowest correlation metric, [15:0] unsigned fraction of 2^16
   0x334   DETECT_ADAPT      160         Adaptive threshold, [7:0] fraction of 256 of the recent peak metric
   0x338   LEARN_THRESHOLD   128         Bootstrap detector, [7:0] fraction of 256 of the recent peak amplitude, not 0
   0x33C   LEADOFF_LEVEL     65536       [23:0] distance from a rail, ADC codes
   0x340   LEADOFF_TIME      200         [15:0] samples at a rail, not 0
   0x344   LEADOFF_RECOVER   1000        [15:0] samples off the rails, not 0
   ======= ================= =========== ==============================================================

The 24-bit coarse fields ignore bits [31:24] on a write and read them as zero.
GATE_DELAY must be larger than the detection latency of the beat source.

.. table:: Host interface (written only while the function is disabled)

   ======= ================= ==== ======= =====================================================
   Offset  Name              Type Reset   Description
   ======= ================= ==== ======= =====================================================
   0x500   DMA_CTRL          RW   0       Bit 0 ENABLE; bit 1 RESTART (write 1, reads 0)
   0x504   DMA_STATUS        RO   0x2     Bit 0 ERROR, bit 1 IDLE
   0x508   RING_BASE_LO      RW   0       Bits [7:0] must be zero
   0x50C   RING_BASE_HI      RW   0
   0x510   RING_SIZE         RW   0       Bytes, a multiple of 256, at least 1024
   0x514   WR_PTR            RO   0       Ring offset of the first unacknowledged byte
   0x518   RD_PTR            RW   0       Ring offset written by the host, a multiple of 8; writable any time
   0x51C   WATERMARK         RW   0       Fill level in bytes for the WATERMARK interrupt
   0x520   FLUSH_TIMEOUT     RW   1024    Idle clocks before a partial burst is written
   0x524   FILL              RO   0       Fill level in bytes
   0x540   SPI_DIV           RW   16      SCLK half period in clocks, 1 to 255
   0x544   ECG_CTRL          RW   0       Bit 0 ENABLE; writable any time
   0x548   ECG_STATUS        RO   0x8     Bit 0 LEAD_OFF, 1 FIT_VALID, 2 TEMPLATE, 3 IDLE
   0x550   FIT_PERIOD_LO     RO   0       Fitted period [31:0], scanner LSBs with 16 fraction bits; a read latches [47:32]
   0x554   FIT_PERIOD_HI     RO   0       Latched fitted period [47:32]
   0x558   FIT_TIME_LO       RO   0       Fitted time of the latest sample [31:0]; a read latches [47:32] and the index
   0x55C   FIT_TIME_HI       RO   0       Latched fitted time [47:32]
   0x560   FIT_INDEX         RO   0       Latched index of that sample
   ======= ================= ==== ======= =====================================================

Writes to RING_BASE_LO, RING_BASE_HI, RING_SIZE, FLUSH_TIMEOUT or WATERMARK
while DMA_CTRL.ENABLE is set are refused with PSLVERR, as is a value that breaks the
alignment rules. A write to SPI_DIV while ECG_CTRL.ENABLE is set, or of a value
outside 1 to 255, is refused the same way.

.. table:: Counters (RO)

   ======================= ========================================================================
   Offset                  Counters
   ======================= ========================================================================
   0x600 + 0x20 s + 4 c    Sector s: c = 0 INVALID, 1 RANGE, 2 LATE, 3 STALE_LATE, 4 FILTERED,
                           5 SINGLES, 6 FORCED
   0x800 + 4 c             Coincidence: 0 WINDOW_FULL, 1 DELAY_FULL, 2 HOLD_CLOSED, 3 PROMPTS,
                           4 DELAYEDS
   0x840 + 4 c             Beats: 0 LATE_RWAVE, 1 RWAVE_DROPPED, 2 NOBEAT_PROMPTS,
                           3 NOBEAT_DELAYEDS, 4 OVERTIME_PROMPTS, 5 OVERTIME_DELAYEDS, 6 BEATS,
                           7 ACCEPTED, 8 REJECTED, 9 MISSED, 10 LEADOFF
   0x880 + 4 c             Output: 0 PROMPTS and 1 DELAYEDS formatted, 2 DROP_PROMPTS,
                           3 DROP_DELAYEDS, 4 DROP_OTHER, 5 WORDS acknowledged (every
                           word but NULL fill, loss markers included)
   0x8C0 + 4 c             ECG: 0 SAMPLES read, 1 MISSING, 2 OVERRUN, 3 LEADOFF entries,
                           4 RWAVES detected, 5 REFRACTORY (either source), 6 RELEARN
   0xA00 + 0x10 g + 4 c    Gate g: 0 accepted prompts, 1 accepted delayeds, 2 rejected prompts,
                           3 rejected delayeds
   ======================= ========================================================================

Sector counters of sectors the build lacks, and gate counters above MAX_GATES,
read as zero. BEATS, ACCEPTED, REJECTED, MISSED and LEADOFF count beat records
as they enter the stream, and REJECTED does not include missed or lead-off
beats. The per-gate counts of a missed or lead-off beat go to the rejected
columns.

Crystal tables
~~~~~~~~~~~~~~

The crystal table of sector s is reached at ``0x10000 + 0x2000 s + 4 c`` for
local crystal c. Data bits [23:12] hold the gain and [11:0] the offset; bits
[31:24] read as zero and are ignored on a write. Every access goes to the
shadow bank, the bank not selected by the active BANK bit. An access waits
with PREADY low while the sector's datapath gives up a read slot. The link is
held with TREADY low for at most two clocks per access, and the access
completes within 4 clocks of its access phase. An access to a crystal at or above N_CRYSTALS or a sector the
build lacks is refused with PSLVERR, as is any table access while the
time-mark class is pending. Table contents are not changed by reset.

Requests that meet
------------------

============================================== ===================================================
Requests                                       Outcome
============================================== ===================================================
APB table access and a datapath read of the    The link is held (TREADY low) for at most two
same sector                                    clocks and the access completes within 4 clocks.
Shadow write while its class is pending        Refused with PSLVERR, no change.
COMMIT while a requested class is pending      Whole write refused with PSLVERR, COMMIT_REFUSED set.
Host RD_PTR write and a WR_PTR advance in      Both take effect. FILL and the room use the new
the same clock                                 values from the next clock.
Counter read while it counts                   The read returns the value before that clock's
                                               increment.
IRQ_STATUS write of 1 and a new event on the   The bit stays set.
same bit in the same clock
Commit, time mark and R-wave on one event time Time mark, its epoch marker, R-wave, verdict,
                                               R-wave class epoch marker, with loss reports
                                               and coincidences keyed before that time
                                               possibly between them.
============================================== ===================================================

Errors and losses
-----------------

=================================================== ============== ===============================================
Cause                                               Where          Action
=================================================== ============== ===============================================
Reserved beat kind, crystal ID not below N_CRYSTALS Ingress        Drop, count INVALID, loss report
Timestamp out of range                              Ingress        Drop, count RANGE, loss report
Late single                                         Ingress        Drop, count LATE, loss report
Single at or before the rejoin time                 Ingress        Drop, count STALE_LATE, loss report
Single with 8 earlier partners                      Coincidence    Drop from pairing, count, loss report
Later single inside a full prompt window            Coincidence    No pair with it, count once, loss report
Delay line full, ninth or full delayed window       Coincidence    No delayed window, count, loss report
Epoch hold full                                     Coincidence    Close old delayed windows, count, loss report
Late R-wave                                         Gate tagger    Insert (see Stream placement), late flag, count
R-wave queue full                                   Gate tagger    Drop, count, loss report
Ring full                                           DMA writer     Drop coincidences, count, DMA loss marker
Write error response                                DMA writer     Stop, ERROR, interrupt, drop and count
Refused APB access                                  Configuration  PSLVERR, no state change
Raw time at or after T before a commit request      Ingress        LATE_COMMIT bit and interrupt
=================================================== ============== ===============================================

Reset
-----

The block has one clock domain and one reset. While ``i_rst_n`` is low every
TREADY is low, AWVALID and WVALID are low, BREADY is low, PREADY and PSLVERR
are low, ``o_irq`` is low and the SPI outputs are idle. Reset clears every
register to its reset value and empties every sorter, queue and buffer. It
does not change the crystal tables. The host memory and its interconnect are
reset with the block, so no response arrives for a burst issued before reset.

Edges are numbered as in the time section, edge 0 being the first at which
``i_rst_n`` is sampled high. In the cycle that ends at edge 0 every register
still holds its reset value, so no transfer completes at edge 0. From the
cycle that ends at edge 1 on, every sector link can accept a beat (TREADY
high) and the APB slave completes a transfer, so an access in the first cycle
after reset completes at edge 1. The DMA writer is disabled until the host
sets ENABLE.
