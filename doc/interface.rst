Osier-MBIST interface specification
===================================

Osier-MBIST tests up to 128 single-port SRAM arrays while the mission keeps
using them. Each array sits behind its own test tile, which runs TRSMarch on the
idle cycles of that array's mission port and keeps the memory readable through a
polarity map while part of it is complemented. A central controller chooses
which arrays run, collects their results and holds the APB4 registers. This
document gives everything you can see at the ports and registers of
``obm_top``, with the numbers and rules that a testbench or a reference model
needs. The method is the one of the TRSMarch paper on parallel transparent BIST
of multiple embedded memory arrays (IEEE Transactions on Computer-Aided Design,
2002), Sections IV, V and VIII, without its bit-serial scan chain and without
its global MISR.

Parameters
----------

Every array has its own depth, width and domain, given as 128-entry tables of
``int unsigned`` (``obm_pkg::obm_table_t``). Only entries 0 to NUM_ARRAYS-1 are
used.

================  ===============  ==========================================
Parameter         Default          Legal values and meaning
================  ===============  ==========================================
NUM_ARRAYS        4                1 to 128 arrays
DEPTH             64 for all       words of array k, any value 64 to 16,384
WIDTH             8 for all        bits of array k, 8 to 144
DOMAIN            0 for all        safety domain of array k, 0 to 7
RADIX             4                fan-out of the test network, 2 to 8
EXTENDED_EN       1                read-sensitive extension built in
FORCED_SLOT_EN    1                forced test slots built in
FAIL_LOG_EN       1                fail log built in
FAIL_LOG_DEPTH    16               fail log entries, 1 to 31
================  ===============  ==========================================

For array k, AW = ``$clog2(DEPTH[k])`` address bits are used and
MAX_W = ``obm_pkg::obm_max_width(WIDTH, NUM_ARRAYS)`` is the widest array of the
build. A build option left at 0 removes its logic. The CAPS register then shows
the feature as absent and a request for it is ignored (see `Build options`_).

Ports
-----

All ports are flat. Array k uses slice k of every mission bus: bit k of the
one-bit buses, bits 14k to 14k+13 of ``m_addr_i`` and bits MAX_W*k to
MAX_W*k+MAX_W-1 of the data buses. Address bits at and above AW and data bits at
and above WIDTH[k] are ignored on input and driven 0 on output.

===================  =========  ================  ===========================================
Port                 Direction  Width             Description
===================  =========  ================  ===========================================
clk_i                in         1                 the only clock, 384 MHz (2.604 ns)
bist_rst_ni          in         1                 test-side reset, active low, synchronous
mission_rst_ni       in         NUM_ARRAYS        mission-side reset of each array, active low, synchronous
m_req_i              in         NUM_ARRAYS        mission request
m_we_i               in         NUM_ARRAYS        mission write (1) or read (0)
m_addr_i             in         14*NUM_ARRAYS     mission word address
m_wdata_i            in         MAX_W*NUM_ARRAYS  mission write data
m_ready_o            out        NUM_ARRAYS        mission port ready
m_rdata_o            out        MAX_W*NUM_ARRAYS  mission read data
m_rvalid_o           out        NUM_ARRAYS        mission read data valid
psel_i               in         1                 APB4 select
penable_i            in         1                 APB4 enable
pwrite_i             in         1                 APB4 write
paddr_i              in         16                APB4 byte address
pwdata_i             in         32                APB4 write data
pstrb_i              in         4                 APB4 write strobes
pprot_i              in         3                 APB4 protection
prdata_o             out        32                APB4 read data
pready_o             out        1                 APB4 ready
pslverr_o            out        1                 APB4 error
irq_o                out        8                 fault interrupt of each domain, level, active high
===================  =========  ================  ===========================================

Mission port
------------

Each array has one mission port, and the RAM behind it is single-port with a
read latency of one cycle. An access is accepted in a cycle in which
``m_req_i[k]`` and ``m_ready_o[k]`` are both high. The accepted request drives
the RAM pins in the same cycle through a two-way select, so the block adds no
read latency.

* A read accepted in cycle t returns its data in cycle t+1 with
  ``m_rvalid_o[k]`` high. ``m_rdata_o`` is defined only while ``m_rvalid_o`` is
  high.
* A write accepted in cycle t is in the RAM from cycle t+1. A read of the same
  word accepted in cycle t+1 returns the new value.
* A request seen while ready is low is not accepted and leaves no trace. The
  master does not have to hold it, and it may change or withdraw it.
* Every mission read returns the true word, which is the value of the last
  accepted mission write to that address, whatever the state of the polarity
  map and of the test. The raw stored word can be complemented, and the port
  hides that from you.
* You must not access an address at or above DEPTH[k] of an array whose depth is
  not a power of two. Such an access is a usage error, and its outcome is not
  specified.

``m_ready_o[k]`` is driven from registered state and from the reset input only.
It never depends on ``m_req_i[k]`` or any other mission input in the same cycle.
Ready is low in exactly these cycles:

* every cycle in which ``mission_rst_ni[k]`` is low,
* the first cycle after ``mission_rst_ni[k]`` goes high,
* a forced slot.

A mission access therefore waits at most one cycle, and the test takes the RAM
in every cycle in which no mission access is accepted, except while
``mission_rst_ni[k]`` is low.

Forced slots
~~~~~~~~~~~~

With forced slots built in (FORCED_SLOT_EN = 1) and enabled (SLOT_CFG.FORCE_EN),
the tile can take one cycle from a busy mission port. Ready is low in cycle t+1,
which is then a forced slot, when all of these hold at the end of cycle t:

* a test operation has been waiting (valid and not granted) for at least
  FORCE_WAIT consecutive cycles up to and including cycle t,
* no forced slot was taken in cycles t-30 to t,
* ``m_req_i[k]`` was low in at least one cycle since the previous forced slot,
  counting the forced slot itself and cycle t.

The third condition is the backlog-drain rule. A mission master that queues its
requests loses one cycle to a forced slot and needs one idle cycle to catch up,
so a second forced slot before that idle cycle would make a queued access wait
two cycles. Forced slots are therefore at least 32 cycles apart, and no accepted
access waits more than one cycle. A mission reset acts on this logic as if a
forced slot had been taken in the first cycle after the reset, so the first
forced slot after a reset falls no earlier than the 33rd cycle after release.
The waiting test operation is granted in the forced slot, unless it has been
withdrawn in that cycle (after an abort, for example), in which case the slot
is lost.

Resets
------

Both resets are active low and synchronous, and each has its own scope. No port
accepts a transfer while the logic behind it is in reset.

==================  ===================================================  ===========================================
Reset               Resets                                               Leaves alone
==================  ===================================================  ===========================================
bist_rst_ni         controller, test network, every sequencer and        every polarity map, every memory, every
                    signature unit, all registers, counters and the      mission port, the forced-slot spacing
                    fail log                                             state
mission_rst_ni[k]   the polarity map of array k (B = 0, both             the other arrays and the whole test side
                    polarities 0), its forced-slot state and its
                    mission read pipeline
==================  ===================================================  ===========================================

Bist reset alone
~~~~~~~~~~~~~~~~

While ``bist_rst_ni`` is low, the mission ports keep working and every read
still returns the true word through the map, which is left as it stood.
``pready_o`` is low in every cycle of the reset, so no APB transfer completes.
No test operation is started during the reset. An operation that a sequencer
presented in the cycle before the reset began may still be carried out in the
first reset cycle, and the wrapper then moves its map with it, so the memory
stays true.

In the first cycle after release, every register holds its reset value and the
TIMESTAMP counter reads 0. An APB transfer can start its setup phase in that
cycle. Each tile whose map is dirty sends RESTORING, restores the map on its own
and then sends ABORTED with cause bist reset. The scheduler counts these arrays
in flight and issues no START during the settle window after release
(STATUS.SETTLING, see Settle window). Each tile can send two events in that
time (RESTORING and, for a short restore, its ABORTED), and the root takes one
event per cycle, so every RESTORING reaches the controller before any decision.

Mission reset alone
~~~~~~~~~~~~~~~~~~~

A mission reset of array k tells the block that the contents of array k are no
longer valid. The map is cleared to B = 0 with both polarities 0, so after the
reset the raw stored words are what the mission reads. The test side of tile k
reacts within a few cycles, without waiting for the reset to end:

* a run or a restore ends at once, without reorganization, with ABORTED (cause
  mission reset),
* every pending test operation is dropped, so no write-back from before the
  reset can reach the RAM after it,
* a START that reaches the tile while its mission reset is low ends at once with
  ABORTED (cause mission reset).

No test slot is granted while ``mission_rst_ni[k]`` is low. ``m_ready_o[k]`` is
low during the reset and in the first cycle after it, so an access presented in
the first cycle after release is accepted in the second. ``m_rvalid_o[k]`` is
low from the second reset cycle on. A read accepted in the cycle before the
reset began still returns its data in the first reset cycle. The test may take
the RAM in the first cycle after release. Other arrays and the controller do
not see the reset except through the events of tile k.

Polarity map
------------

Each wrapper keeps one boundary B (0 to DEPTH) and two polarity bits, P_low for
the words below B and P_high for the words at or above it. The polarity of word
a is P(a) = P_low if a < B, and P_high otherwise. The raw stored word is the
true word XOR P(a) replicated over the width. The map is reset only by
``mission_rst_ni[k]``, to B = 0 and P_low = P_high = 0, because that reset also
invalidates the memory.

Mission accesses go through the map:

* a read accepted in cycle t returns the raw word XOR P(a), with P(a) taken from
  the map in cycle t,
* a write stores wdata XOR P(a) and leaves the map alone, except for the edge
  write during reorganization (below).

Canonical form and the dirty test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The map is always canonical: 0 < B < DEPTH exactly when P_low differs from
P_high. When a step brings B to DEPTH, P_high takes the value of P_low, and when
it brings B to 0, P_low takes the value of P_high. A uniform map therefore has
P_low = P_high, and no polarity of an empty side survives.

The map is dirty when (B > 0 and P_low = 1) or (B < DEPTH and P_high = 1), and
clean otherwise. Reorganization, its end, the ABORTED event and the restore
after a bist reset all use this one test. The edge of a dirty map is the word
that the next restoring step will complement:

* B-1, stepping down, when B > 0 and P_low = 1,
* B, stepping up, otherwise.

Steps
~~~~~

Only a test write-back or an edge write moves the map, and it does so in the
same cycle as the RAM write, so the RAM and the map never disagree. A test
write-back carries an address a and a direction, and stores the complement of
the raw word returned by the fetch read of a. The wrapper holds that raw word
and the fetch address itself.

=============  =============================================  ==================================
Step           Legal when                                     Map after the step
=============  =============================================  ==================================
up at a        a = B and 0 < B < DEPTH, or the map is         B = a+1, P_low = NOT old P(a)
               uniform and a = 0 (re-anchor to B = 0 first)
down at a      a = B-1 and 0 < B < DEPTH, or the map is       B = a, P_high = NOT old P(a)
               uniform and a = DEPTH-1 (re-anchor to
               B = DEPTH first)
=============  =============================================  ==================================

The result is then made canonical. A re-anchor moves B of a uniform map to the
other end without changing any P(a). An ascending scan2 starts from B = 0 and a
descending one from B = DEPTH.

Refused write-backs
~~~~~~~~~~~~~~~~~~~

The wrapper refuses a write-back that is not a legal step, or whose address is
not the outstanding fetch address, or whose fetch is no longer live. A refused
write-back is granted its slot but writes nothing and leaves the map alone. The
wrapper reports it to the sequencer and an assertion in the wrapper checker
fires. The sequencer never issues one in correct operation, so at the top level
you only see the assertion.

The fetch is live from the grant of its fetch read until the first of these:
the grant of its write-back, an accepted mission write to the same address, an
edge write during reorganization (whatever address the fetch holds, because the
edge has moved), a mission reset, or a drop by the sequencer (at an abort and
during a bist reset).
Each fetch read replaces the outstanding fetch address. A
mission write to the live fetch address kills the fetch, and the sequencer then
drops the write-back and fetches again. Because nothing else writes the RAM, a
live fetch always holds the current raw word of its address.

Edge write during reorganization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the sequencer reorganizes and the map is dirty, an accepted mission write
to the edge word makes the step itself. The wrapper stores wdata unchanged,
because the word has polarity 0 after the step, and moves the map in the same
cycle exactly as a write-back to that word would. The outstanding fetch of that
word is killed, so its write-back is dropped and the restore continues at the
new edge. A word that the mission writes often therefore cannot hold the
restore back. A mission write to the edge word outside reorganization, or while
the map is clean, is an ordinary write.

Reorganization always fetches the current edge word, so the next step order
follows the paper's rule: a map left by an interrupted M1 or M5 scan2 is
restored downward from the break point, and one left by M2 or M4 upward.

TRSMarch run
------------

A run applies the ten steps below to the array's own n = DEPTH words. Up means
addresses 0 to n-1 and down means n-1 to 0. Nothing is issued past the last
word, so a shallow or non-power-of-two array simply ends each element sooner
and sees no vertically redundant operation. Operations are issued strictly in
the order of the table, one word after the other, and all operations on a word
come before any operation on the next word.

=========  =====  =================================  ===================  =====================
Step       Order  Operations on each word            Signature (input)    Map at the end
=========  =====  =================================  ===================  =====================
M1 scan1   up     r                                  S1 (true)            clean
M1 scan2   up     rf, w~ (extended: r, rf, w~)       S1B (true)           all complemented
M2 scan1   up     r                                  S2 (inverted)        all complemented
M2 scan2   up     rf, w~ (extended: r, rf, w~)       S2B (inverted)       clean, B = DEPTH
M3         up     r                                  S3 (true)            clean
M4 scan1   down   r                                  S4 (true)            clean
M4 scan2   down   rf, w~ (extended: r, rf, w~)       S4B (true)           all complemented
M5 scan1   down   r                                  S5 (inverted)        all complemented
M5 scan2   down   rf, w~ (extended: r, rf, w~)       S5B (inverted)       clean, B = 0
M6         down   r                                  S6 (true)            clean
=========  =====  =================================  ===================  =====================

In the table, r is a read compressed into the signature of its row, rf is a
fetch read that is not compressed, and w~ is the write-back of the complement
of the raw word returned by the rf just before it. A base run leaves out the
extended reads, and the S1B, S2B, S4B and S5B signatures do not exist in
it. The mode of a run is the EXTENDED bit of its domain at the START, and it is
always base when EXTENDED_EN = 0.

=========  ===========  ===========  ===================================
Mode       Reads        Writes       Example, n = 120
=========  ===========  ===========  ===================================
base       10n          4n           1,200 reads and 480 writes
extended   14n          4n           1,680 reads and 480 writes
=========  ===========  ===========  ===================================

These counts are exact for a run that ends with DONE. The write-back of a word
is granted at the earliest two cycles after its fetch read, because the fetched
word is registered first. Element changes cost no cycle. Mission reads may fall
between any two test operations and do not disturb the run.

Signatures and compare points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each signature starts from the MISR seed, compresses the raw data of its reads
in order, complemented for an inverted-input signature, and ends with its last
word. The signature unit holds a reference R. S1 and S4 load R. S2, S3, S5 and
S6 are compared with R and then load it. S1B, S2B, S4B and S5B are compared with
the scan1 signature of their own element and do not load R. A compare is exact
over all WIDTH bits. A mismatch sets the fail mask bit of its compare point.

===  =============  ========================================
Bit  Compare point  Made in
===  =============  ========================================
0    S1B vs S1      extended runs only, at the end of M1
1    S2 vs S1       at the end of M2 scan1
2    S2B vs S2      extended runs only, at the end of M2
3    S3 vs S2       at the end of M3
4    S4B vs S4      extended runs only, at the end of M4
5    S5 vs S4       at the end of M5 scan1
6    S5B vs S5      extended runs only, at the end of M5
7    S6 vs S5       at the end of M6
===  =============  ========================================

The compare points are numbered in the order in which they are made. The first
failing pair is the lowest set bit of the fail mask, which is the compare that
failed first. It is valid when the mask is not zero and reads 0 otherwise. A
base run never sets bits 0, 2, 4 or 6. A failing run still runs to its end,
because its later write-backs restore the memory, and it reports every failing
compare.

Every START seeds the MISR and clears R, the fail mask and the first failing
pair. Read data still in flight when a run aborts is discarded, so nothing of an
aborted run reaches the next one. A compare whose last read had not returned
before the abort is not made.

On a fault-free array every compare matches, whatever the mission wrote before
the run and whatever it reads during it.

MISR
~~~~

The MISR of array k is WIDTH[k] = W bits wide and uses internal XOR feedback with
one fixed primitive polynomial of degree W. With state s, input word d (the raw
read data, complemented for an inverted-input signature) and POLY_W the
coefficients of x^(W-1) down to x^0 of the polynomial (bit 0 is always 1), one
read updates the state as follows::

    s' = {s[W-2:0], 1'b0} ^ (s[W-1] ? POLY_W : '0) ^ d

Every signature starts from the seed s = 1 (bit 0 set, all other bits 0). For
example, at W = 8 (POLY_W = 0x1D) the reads 0x80, 0x01 and 0xFF take the state
from the seed to 0x82, 0x18 and 0xCF. The polynomial of width W is the primitive trinomial x^W + x^k + 1 with the smallest
k, and where no primitive trinomial of degree W exists, the primitive
pentanomial x^W + x^k1 + x^k2 + x^k3 + 1 (k1 > k2 > k3) with the
lexicographically smallest (k1, k2, k3). The table lists the exponents of the
nonzero terms, highest first. The same table is compiled into
``rtl/obm_misr_pkg.sv``, and ``scripts/gen_misr_table.py`` produces both.

=====  ==================  =====  ==================  =====  ==================
Width  Exponents           Width  Exponents           Width  Exponents
=====  ==================  =====  ==================  =====  ==================
8      8, 4, 3, 2, 0       54     54, 8, 6, 3, 0      100    100, 37, 0
9      9, 4, 0             55     55, 24, 0           101    101, 7, 6, 1, 0
10     10, 3, 0            56     56, 7, 4, 2, 0      102    102, 6, 5, 3, 0
11     11, 2, 0            57     57, 7, 0            103    103, 9, 0
12     12, 6, 4, 1, 0      58     58, 19, 0           104    104, 11, 10, 1, 0
13     13, 4, 3, 1, 0      59     59, 7, 4, 2, 0      105    105, 16, 0
14     14, 5, 3, 1, 0      60     60, 1, 0            106    106, 15, 0
15     15, 1, 0            61     61, 5, 2, 1, 0      107    107, 9, 7, 4, 0
16     16, 5, 3, 2, 0      62     62, 6, 5, 3, 0      108    108, 31, 0
17     17, 3, 0            63     63, 1, 0            109    109, 5, 4, 2, 0
18     18, 7, 0            64     64, 4, 3, 1, 0      110    110, 6, 4, 1, 0
19     19, 5, 2, 1, 0      65     65, 18, 0           111    111, 10, 0
20     20, 3, 0            66     66, 9, 8, 6, 0      112    112, 11, 6, 4, 0
21     21, 2, 0            67     67, 5, 2, 1, 0      113    113, 9, 0
22     22, 1, 0            68     68, 9, 0            114    114, 11, 2, 1, 0
23     23, 5, 0            69     69, 6, 5, 2, 0      115    115, 8, 7, 5, 0
24     24, 4, 3, 1, 0      70     70, 5, 3, 1, 0      116    116, 6, 5, 2, 0
25     25, 3, 0            71     71, 6, 0            117    117, 5, 2, 1, 0
26     26, 6, 2, 1, 0      72     72, 10, 9, 3, 0     118    118, 33, 0
27     27, 5, 2, 1, 0      73     73, 25, 0           119    119, 8, 0
28     28, 3, 0            74     74, 7, 4, 3, 0      120    120, 9, 6, 2, 0
29     29, 2, 0            75     75, 6, 3, 1, 0      121    121, 18, 0
30     30, 6, 4, 1, 0      76     76, 5, 4, 2, 0      122    122, 6, 2, 1, 0
31     31, 3, 0            77     77, 6, 5, 2, 0      123    123, 2, 0
32     32, 7, 6, 2, 0      78     78, 7, 2, 1, 0      124    124, 37, 0
33     33, 13, 0           79     79, 9, 0            125    125, 7, 6, 5, 0
34     34, 8, 4, 3, 0      80     80, 9, 4, 2, 0      126    126, 7, 4, 2, 0
35     35, 2, 0            81     81, 4, 0            127    127, 1, 0
36     36, 11, 0           82     82, 9, 6, 4, 0      128    128, 7, 2, 1, 0
37     37, 6, 4, 1, 0      83     83, 7, 4, 2, 0      129    129, 5, 0
38     38, 6, 5, 1, 0      84     84, 13, 0           130    130, 3, 0
39     39, 4, 0            85     85, 8, 2, 1, 0      131    131, 8, 3, 2, 0
40     40, 5, 4, 3, 0      86     86, 6, 5, 2, 0      132    132, 29, 0
41     41, 3, 0            87     87, 13, 0           133    133, 9, 8, 2, 0
42     42, 7, 4, 3, 0      88     88, 11, 9, 8, 0     134    134, 57, 0
43     43, 6, 4, 3, 0      89     89, 38, 0           135    135, 11, 0
44     44, 6, 5, 2, 0      90     90, 5, 3, 2, 0      136    136, 8, 3, 2, 0
45     45, 4, 3, 1, 0      91     91, 8, 5, 1, 0      137    137, 21, 0
46     46, 8, 7, 6, 0      92     92, 6, 5, 2, 0      138    138, 8, 7, 1, 0
47     47, 5, 0            93     93, 2, 0            139    139, 8, 5, 3, 0
48     48, 9, 7, 4, 0      94     94, 21, 0           140    140, 29, 0
49     49, 9, 0            95     95, 11, 0           141    141, 13, 6, 1, 0
50     50, 4, 3, 2, 0      96     96, 10, 9, 6, 0     142    142, 21, 0
51     51, 6, 3, 1, 0      97     97, 6, 0            143    143, 5, 3, 2, 0
52     52, 3, 0            98     98, 11, 0           144    144, 7, 4, 2, 0
53     53, 6, 2, 1, 0      99     99, 7, 5, 4, 0
=====  ==================  =====  ==================  =====  ==================

Commands and events
-------------------

The controller and the tiles talk through the test network. You cannot drive it
from the ports, but its rules decide what you see in the registers and at the
RAM. Commands go down the tree, one per cycle at most, registered once per
level, in order and never stalled. Events come up with valid and ready through a
round-robin merge at each node. The controller always accepts events, one per
cycle, and commands never wait for events, so the network cannot deadlock.

=========  ===========================================  ==============================
Command    Fields                                       Sent when
=========  ===========================================  ==============================
START      array, mode (base or extended)               the scheduler issues a run
ABORT      array                                        a soft disable
CONFIG     force enable, FORCE_WAIT, STALL_LIMIT        SLOT_CFG or STALL_LIMIT is
           (broadcast)                                  written
=========  ===========================================  ==============================

When ABORT, CONFIG and START are ready in the same cycle, ABORT goes first, then
CONFIG, then START. After a bist reset every tile holds the reset values of
SLOT_CFG and STALL_LIMIT, so no CONFIG is needed.

===========  ==========================================  =============================
Event        Fields                                      Meaning
===========  ==========================================  =============================
RESTORING    array                                       the tile restores a dirty map
                                                         on its own after a bist reset
DONE         array, fail, fail mask, first pair          the run ended, terminal
ABORTED      array, cause, fail, fail mask, first pair   the run or restore ended
                                                         early and the map is clean,
                                                         terminal
PARKED       array, cause, fail, fail mask, first pair   a restore got no slot for
                                                         STALL_LIMIT cycles, terminal
===========  ==========================================  =============================

The fail bit is set when the fail mask is not zero. The fail mask and first pair
of ABORTED and PARKED hold the compares completed before the abort, and are zero
when no run had begun in the in-flight period. PARKED always carries cause
stalled, because it is the restore that stalled.

=================  ==========================================================
Cause              Raised by
=================  ==========================================================
NONE (0)           DONE
MISSION_WRITE (1)  a mission write accepted while the run was active
SOFT (2)           an ABORT command
STALLED (3)        no grant for STALL_LIMIT consecutive cycles, and every PARKED
MISSION_RESET (4)  ``mission_rst_ni[k]`` during a run, a restore or a waiting START
BIST_RESET (5)     RESTORING, and the ABORTED of a restore that began at bist
                   reset release and ended without a mission reset
=================  ==========================================================

In flight
~~~~~~~~~

An array is in flight from the cycle the controller issues its START, or accepts
its RESTORING, until the controller accepts its terminal event. The tile sends
exactly one terminal event (DONE, ABORTED or PARKED) for every in-flight period,
and a RESTORING, if any, always comes before it. Events of one tile arrive in
the order sent, and the order between tiles is free. The concurrency slot of an
array stays taken until its map is clean again, or until it parks.

The ARRAY_STATUS.STATE field follows the controller's view:

==========  =================================================================
State       From, until
==========  =================================================================
IDLE        reset, or a DONE or ABORTED, until the next START or RESTORING
RUNNING     a START, until its terminal event
RESTORING   an accepted RESTORING, until its terminal event
PARKED      a PARKED, until the next START (or a bist reset)
==========  =================================================================

Runs
~~~~

A run is active from its first granted operation until its last read has been
granted. A run ends early in these cases:

* a mission write accepted while the run is active aborts it with cause mission
  write,
* an ABORT that reaches the tile from the START until the last read is granted
  aborts it with cause soft,
* a stretch of STALL_LIMIT consecutive cycles in which its operation waits
  without a grant, counted from the START, aborts it with cause stalled
  (STALL_LIMIT = 0 turns this off).

A mission write accepted before the first grant does not abort the run, because
nothing has been read yet, and neither does one accepted after the last read has
been granted. A stall stretch restarts after every grant. A run that is not
aborted ends with DONE once its last compare has completed. A write-back that
has not been granted when its run aborts is dropped. A START that reaches a tile with an active run is a
protocol error that the controller never commits. The tile ignores it and an
assertion fires.

Aborts and restores
~~~~~~~~~~~~~~~~~~~

After an abort the tile reorganizes while its map is dirty, one fetch and one
write-back per word at the edge, and sends ABORTED once the map is clean. If
the map is already clean, ABORTED follows at once. A restore fetch that waits
for its slot follows the edge, so its address changes when a mission edge write
moves the map. A fetch held at its first address would lead to a write-back
that the wrapper must refuse. Further mission writes and ABORT
commands during the restore change neither the cause nor the outcome. Mission
reads and writes go on as usual, and a mission write to the edge word makes the
step itself (see `Edge write during reorganization`_).

A restore whose operation waits STALL_LIMIT consecutive cycles without a grant
parks. The tile stops issuing, keeps its map dirty and sends PARKED, which ends
the in-flight period. The memory stays true through the map. The scheduler
marks the array due again and the results unit marks it starved, so the array
is retried like any due array. A START to a parked tile first resumes the
restore and then runs.

At bist reset release a tile with a dirty map sends RESTORING, restores and
then sends ABORTED with cause bist reset, or PARKED if the restore stalls.

Waiting START
~~~~~~~~~~~~~

A START that reaches a tile whose map is dirty waits until the restore has
cleaned the map and then runs. This happens with a parked tile, and also with a
tile that is still restoring after a bist reset when the START overtakes its
RESTORING (which the settle window prevents in normal operation). The restore and the run form one in-flight period
with one terminal event. An ABORT while the START waits cancels it, and the tile
answers ABORTED with cause soft once the map is clean. An ABORT to an idle tile
is ignored.

Mission reset and the test
~~~~~~~~~~~~~~~~~~~~~~~~~~

A mission reset of a tile that is running, restoring or holding a waiting START
ends the in-flight period at once with ABORTED, cause mission reset, without
reorganization, because the wrapper has cleared the map. A START that reaches a
tile under mission reset ends at once the same way. A mission reset of an idle
or parked tile sends nothing, and leaves it with a clean map. If the tile has
already raised its terminal event when the mission reset arrives, that event
stands and no second one is sent.

Scheduler
---------

The scheduler decides which due arrays run. It shares test time between the
eight domains by stride scheduling, so each domain's share of in-flight cycles
follows its weight, and it keeps at most CAP runs in flight.

Due bits and period timers
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every array has a due bit. The due bit is:

* set for every enabled array of a domain when that domain's period timer
  expires,
* set by a software write of 1 to ARRAY_DUE,
* set again by ABORTED with cause mission write or stalled, and by PARKED,
* cleared when a START is issued to the array.

Setting works even while the array is in flight, and a set in the same cycle as
the START's clear wins. ABORTED with cause soft, mission reset or bist reset
leaves the due bit alone. Clearing an enable does not clear a due bit.

A global prescaler counts cycles from bist reset release and ticks once every
PRESCALE+1 cycles. Each domain's period timer counts ticks while the global
ENABLE and the domain ENABLE are both set, and is held at 0 otherwise. At a tick
on which the timer has reached PERIOD, it expires and restarts from 0, so the
timer expires on every (PERIOD+1)-th tick, and on every tick when PERIOD is 0.
A domain's arrays therefore become due every (PERIOD+1) x (PRESCALE+1) cycles.
Enabling a domain makes nothing due at once. Write ARRAY_DUE when you want a run
before the first expiry.

Eligibility
~~~~~~~~~~~

An array is a candidate when it is due, its ARRAY_EN bit is set and it is not
in flight. A domain is eligible when the global ENABLE and its own ENABLE are
set and it has at least one candidate. An array in flight is never a candidate,
so a period shorter than a run only leaves the due bit set until the terminal
event.

Pass and charge
~~~~~~~~~~~~~~~

Each domain d has a 48-bit pass and a stride taken from its weight w (1 to 16).

==  =======  ==  =======  ==  =======  ==  =======
w   Stride   w   Stride   w   Stride   w   Stride
==  =======  ==  =======  ==  =======  ==  =======
1   720720   5   144144   9   80080    13  55440
2   360360   6   120120   10  72072    14  51480
3   240240   7   102960   11  65520    15  48048
4   180180   8   90090    12  60060    16  45045
==  =======  ==  =======  ==  =======  ==  =======

Every cycle, pass_d grows by its charge, which is stride_d times the number of
arrays of domain d in flight. The charge is a register reloaded every cycle, so
it follows a change of the weight or of the in-flight count within two cycles.
Charging per in-flight cycle makes the length of a run irrelevant to the share.

The reference pass is the lowest pass among the domains that are eligible or
have an array in flight. It comes from a pipelined minimum, so it lags the
passes by a few cycles. A domain that becomes eligible while none of its arrays
is in flight has its pass raised to the reference, if that is higher. The
reference was formed while the domain took no part, so it is the lowest pass
among the other domains, and idle time earns no credit.

No pass wraps. Every pass is clamped to the reference plus 2^40. When the
reference reaches 2^47, 2^46 is subtracted from every pass, and a pass below
2^46 becomes 0.

Decisions
~~~~~~~~~

A decision starts when the in-flight count is below CAP, the settle window is
over, no other decision is in progress and at least one domain is eligible. It
takes a few pipelined cycles:

#. If any eligible domain has been passed over AGE_LIMIT decisions in a row,
   only such aged domains compete, and the first of them in round-robin order,
   starting after the domain chosen last (domain 7 after a bist reset, so the
   order starts at domain 0), is chosen whatever its pass.
   Otherwise the eligible domain with the lowest pass is chosen, and ties go
   round-robin in the same order.
#. Within the chosen domain, the first candidate after that domain's
   round-robin pointer, in ascending array order with wrap-around, is chosen.
   Every array pointer resets to array 0, so after a bist reset a domain's
   first pick is its lowest-numbered candidate above array 0, and array 0
   comes last in that round.
#. In the cycle it is issued, the START is checked again against the global,
   domain and array enables, the due bit, the in-flight bit, the in-flight count
   against CAP and the settle window. If any check fails, the decision is
   dropped and changes nothing.

An issued START clears the due bit, marks the array in flight, adds stride_d to
the charge, moves the domain's array pointer to the chosen array and updates the
ages. A domain's age counts the decisions at which it was eligible and not
chosen. It returns to 0 when the domain is chosen or is not eligible at a
decision. AGE_LIMIT = 0 turns aging off. The mode of the START is the domain's
EXTENDED bit at issue.

Aging guarantees every eligible domain one pick in AGE_LIMIT + 8 decisions (one
in AGE_LIMIT + 1 while no other domain is aged). A small AGE_LIMIT therefore
overrides the weights. At the default of 255 it binds
only for a domain that would otherwise wait more than 255 decisions, and the
shares follow the weights.

CAP is 1 to 16. The in-flight count can exceed CAP after a bist reset, because
restoring arrays are counted without a check, and START waits until the count
is below CAP again. Lowering CAP aborts nothing.

Settle window
~~~~~~~~~~~~~

For 2 * NUM_ARRAYS + 4 * L + 16 cycles after bist reset release
(STATUS.SETTLING = 1), no START is issued, so every RESTORING reaches the
controller before the first decision. L = ceil(log_RADIX(NUM_ARRAYS)), at least
1, is the number of levels of network nodes. At 4 arrays and radix 4, L is 1
and the window is 28 cycles. Each RESTORING marks its array in flight and adds
to the charge. A tile sends RESTORING only in its first cycle after bist reset,
so a RESTORING never finds its array already in flight, and the checkers treat
one that does as an error.

Soft disable
~~~~~~~~~~~~

When the global, a domain or an array enable is cleared, every array in flight
that loses its enable is sent one ABORT. The ABORTs go out one per cycle. If the
enable is set again before its ABORT has gone out, the ABORT may or may not be
sent. An ABORT reaches a restoring tile harmlessly, unless a START is waiting
there, which it cancels. An array that becomes in flight through RESTORING while
disabled is not sent an ABORT, because its restore cannot be stopped.

Starvation
~~~~~~~~~~

The results unit keeps a consecutive-abort count per array. Every ABORTED with a
cause other than bist reset, and every PARKED, adds 1 (saturating at 255). The
array is marked starved when the count after an abort is at or above its
domain's STARVE_LIMIT (0 means never), and at once by PARKED. Any DONE clears
the count and the starved mark. The STARVED interrupt is raised when an array
becomes starved.

Registers
---------

The APB4 slave decodes a 16-bit byte address as a global page at 0x0000 and one
page of 4 KiB per domain at 0x1000 x (d+1), d = 0 to 7. Registers are 32 bits
wide and word aligned. Reserved bits read 0 and ignore writes.

=========  =================================================================
Access     Meaning
=========  =================================================================
RO         read only, writes are ignored without error
RW         read and write
W1C        a written 1 clears the bit
W1S        a written 1 sets the bit, reads return the current state
WO         write only, reads return 0
RC         read only, any write with a nonzero PSTRB clears the whole counter
=========  =================================================================

APB4 transfers
~~~~~~~~~~~~~~

Every transfer takes exactly one wait state. ``pready_o`` is low in the first
access-phase cycle and high in the second, so a transfer takes three cycles
from its setup phase. Read data are sampled in the first access-phase cycle and
are valid only while ``pready_o`` is high. A write to an RW field takes effect
at the end of the first access-phase cycle. A write that acts on state owned by
the scheduler or the results unit (an ARRAY_DUE set, an RC counter clear, a W1C
clear of IRQ_STATUS or OVERFLOW, and LOG_POP) is passed on as a registered
strobe and takes effect at the end of the second access-phase cycle, the one in
which ``pready_o`` is high. In both cases a following transfer already sees it.
``pready_o`` is low in every cycle of a bist reset. A transfer that is under way
when the reset is released is taken up again from its address, and completes in
the third cycle after release.

``pslverr_o`` is raised with ``pready_o`` in these cases, and is low otherwise:

* an address that no register occupies, including pages 9 to 15, ARRAY_STATUS
  entries at or above NUM_ARRAYS and any address with paddr_i[1:0] not 0,
* a write with ``pprot_i[0]`` = 0 (unprivileged).

A transfer with an error reads 0 and writes nothing. Reads are allowed at any
PPROT. A byte whose strobe is low is not written, and W1C and W1S bits act only
within strobed bytes. A counter clears on any write with a nonzero PSTRB.
LOG_POP acts when ``pstrb_i[0]`` and ``pwdata_i[0]`` are both 1.

Global page
~~~~~~~~~~~

======  ==============  ======  ========  ==================  ===================================================
Offset  Register        Bits    Access    Reset               Field
======  ==============  ======  ========  ==================  ===================================================
0x000   ID              31:0    RO        0x4F424D31          block identifier
0x004   CAPS            7:0     RO        NUM_ARRAYS          NUM_ARRAYS (128 reads as 0x80)
\                       8       RO        EXTENDED_EN         extension built in
\                       9       RO        FORCED_SLOT_EN      forced slots built in
\                       10      RO        FAIL_LOG_EN         fail log built in
\                       15:12   RO        RADIX               network radix
\                       23:16   RO        FAIL_LOG_DEPTH      log entries, 0 without the log
0x008   CTRL            0       RW        0                   ENABLE, global enable
\                       12:8    RW        4                   CAP, 0 is written as 1, above 16 as 16
0x00C   SLOT_CFG        0       RW        1                   FORCE_EN, RO 0 when FORCED_SLOT_EN = 0
\                       15:8    RW        32                  FORCE_WAIT, 0 is written as 1
0x010   STALL_LIMIT     15:0    RW        4096                cycles without a grant, 0 turns the watchdog off
0x014   SCHED_CFG       7:0     RW        255                 AGE_LIMIT, 0 turns aging off
\                       31:16   RW        0                   PRESCALE
0x018   STATUS          7:0     RO        0                   IN_FLIGHT, arrays in flight
\                       8       RO        1                   SETTLING, settle window after bist reset
0x01C   TIMESTAMP       31:0    RO        0                   cycles since bist reset release, wraps
0x020   LOG_STATUS      4:0     RO        0                   COUNT, entries in the fail log
\                       8       W1C       0                   OVERFLOW, an entry was dropped
0x024   LOG_ENTRY0      6:0     RO        0                   ARRAY of the head entry
\                       10:8    RO        0                   DOMAIN
\                       11      RO        0                   ABORTED, entry from ABORTED or PARKED
\                       14:12   RO        0                   FIRST_PAIR
\                       23:16   RO        0                   FAIL_MASK
\                       31      RO        0                   VALID, the log is not empty
0x028   LOG_ENTRY1      31:0    RO        0                   TIMESTAMP of the head entry
0x02C   LOG_POP         0       WO        0                   1 removes the head entry, no effect when empty
0x040   ARRAY_EN[j]     31:0    RW        1 for each array    bit i enables array 32j+i, j = 0 to 3
        (+4j)                                                 (absent arrays RO 0)
0x050   ARRAY_DUE[j]    31:0    W1S       0                   due bit of array 32j+i
        (+4j)                                                 (absent arrays RO 0)
0x060   ARRAY_INFLIGHT  31:0    RO        0                   in-flight bit of array 32j+i
        [j] (+4j)                                             (absent arrays RO 0)
0x800   ARRAY_STATUS    1:0     RO        0                   STATE (0 idle, 1 running, 2 restoring, 3 parked)
        [k] (+4k)
\                       3:2     RO        0                   OUTCOME of the last terminal event (0 none, 1 pass,
                                                              2 fail, 3 aborted or parked)
\                       6:4     RO        0                   CAUSE of the last ABORTED or PARKED, kept by DONE
\                       15:8    RO        0                   FAIL_MASK of the last terminal event
\                       18:16   RO        0                   FIRST_PAIR of the last terminal event
\                       19      RO        0                   STARVED
\                       27:20   RO        0                   CONSEC_ABORTS, saturating at 255
\                       30:28   RO        DOMAIN[k]           DOMAIN of the array
======  ==============  ======  ========  ==================  ===================================================

TIMESTAMP reads 0 in the first cycle after bist reset release. A read returns
its value in the first access-phase cycle. SETTLING reads 1 from release for
the settle window (see Settle window).

Domain pages
~~~~~~~~~~~~

Page d starts at 0x1000 x (d+1).

======  ============  ======  ======  =====  ===================================================
Offset  Register      Bits    Access  Reset  Field
======  ============  ======  ======  =====  ===================================================
0x000   DCTRL         0       RW      0      ENABLE, domain enable
\                     1       RW      0      EXTENDED, run mode, RO 0 when EXTENDED_EN = 0
\                     12:8    RW      1      WEIGHT, 0 is written as 1, above 16 as 16
\                     23:16   RW      8      STARVE_LIMIT, 0 means never starved
0x004   PERIOD        31:0    RW      0      period in prescaler ticks
0x008   RUN_COUNT     31:0    RC      0      runs ended with DONE, saturating
0x00C   ABORT_COUNT   31:0    RC      0      ABORTED and PARKED events, saturating
0x010   FAIL_COUNT    31:0    RC      0      failing DONE, and ABORTED or PARKED with a
                                             nonzero fail mask, saturating
0x014   IRQ_STATUS    0       W1C     0      FAIL
\                     1       W1C     0      STARVED
0x018   IRQ_ENABLE    0       RW      0      FAIL
\                     1       RW      0      STARVED
0x01C   DSTATUS       7:0     RO      0      IN_FLIGHT, arrays of this domain in flight
======  ============  ======  ======  =====  ===================================================

Results and interrupts
~~~~~~~~~~~~~~~~~~~~~~

The results unit registers each terminal event in the cycle the controller
accepts it and updates the array status, the domain counters, the interrupt
status and the fail log in the next cycle. Events never wait for it.

=========================  ===================================================================
Event                      Updates
=========================  ===================================================================
DONE, mask zero            RUN_COUNT +1, CONSEC_ABORTS and STARVED cleared, OUTCOME pass
DONE, mask nonzero         RUN_COUNT +1, FAIL_COUNT +1, log push, FAIL interrupt,
                           CONSEC_ABORTS and STARVED cleared, OUTCOME fail
ABORTED, not bist reset    ABORT_COUNT +1, CONSEC_ABORTS +1, STARVED when the count is at or
                           above STARVE_LIMIT, OUTCOME aborted
ABORTED, bist reset        ABORT_COUNT +1, OUTCOME aborted
PARKED                     ABORT_COUNT +1, CONSEC_ABORTS +1, STARVED at once, OUTCOME aborted
ABORTED or PARKED,         also FAIL_COUNT +1, log push with ABORTED = 1, FAIL interrupt
mask nonzero
=========================  ===================================================================

A FAIL or STARVED status bit of domain d is set by an event of an array of
domain d, whatever IRQ_ENABLE holds. ``irq_o[d]`` is high while any bit of
IRQ_STATUS and IRQ_ENABLE of domain d are both set. It is driven from
registers and rises two cycles after the controller accepts the event.

The fail log is a FIFO of FAIL_LOG_DEPTH entries. The head is shown in
LOG_ENTRY0 and LOG_ENTRY1 and stays there until popped. A push to a full log is
dropped and sets OVERFLOW, which stays set until you clear it. Reading the head
does not pop it.

Build options
~~~~~~~~~~~~~

=================  ====================================================================
Option at 0        Effect
=================  ====================================================================
EXTENDED_EN        DCTRL.EXTENDED reads 0 and ignores writes, every run is base, and
                   fail mask bits 0, 2, 4 and 6 are never set
FORCED_SLOT_EN     SLOT_CFG.FORCE_EN reads 0 and ignores writes, ready is never low for
                   a forced slot
FAIL_LOG_EN        LOG_STATUS, LOG_ENTRY0 and LOG_ENTRY1 read 0, LOG_POP is ignored,
                   CAPS.FAIL_LOG_DEPTH reads 0, and no transfer to them raises an error
=================  ====================================================================

Requests that meet
------------------

The table gives the outcome wherever two requests can meet on one address or
resource in one cycle, or states that the order is free. Where the order is
free, a testbench must accept every listed outcome.

==========================================  ====================================================
Meeting                                     Outcome
==========================================  ====================================================
mission access and test operation on one    the mission access is accepted and the test waits,
RAM                                         except in a forced slot, where ready is low and the
                                            test is granted
mission write and a pending write-back to   the write is stored, the fetch is killed and the
the same word                               write-back is dropped, during a run the run aborts
                                            and during a restore the word is fetched again
mission write to the edge word during a     the write makes the step (stored unchanged, map
restore                                     moves in the same cycle), the pending write-back is
                                            dropped
mission write to word B in the last cycle   an ordinary write, because an edge write needs a
of a restore, when the map is already       dirty map
clean
edge write and a waiting restore fetch      the fetch follows the new edge in the next cycle
mission write and the last read of a run    they cannot share a cycle, a write accepted after
                                            the last read was granted does not abort the run
ABORT and the end of a run                  free, the tile answers either DONE or ABORTED (soft),
                                            exactly one
ABORT and a mission write in one run        the first to reach the sequencer sets the cause, in
                                            the same cycle the cause is mission write, and the
                                            top level must accept either
START and a restore                         the START waits until the map is clean, one
                                            terminal event for both
START and ABORT for a waiting START         the ABORT cancels the START, ABORTED (soft)
START and a mission reset                   ABORTED (mission reset) at once
ABORT or a stall and a mission reset        the mission reset wins, ABORTED (mission reset)
bist reset and a mission reset together     each does its own part, the tile leaves the bist
                                            reset with a clean map and sends no RESTORING
mission reset and a raised terminal event   the raised event stands, no second event
bist reset and a run                        the run is lost without an event, the tile restores
                                            with RESTORING and ABORTED (bist reset)
START and a clear of an enable              the issue stage sees the enable of its own cycle,
                                            a START issued in that cycle is followed by an ABORT
due set (expiry or ARRAY_DUE) and START     the set wins, the array stays due
clear of the same array
RESTORING and START of the same array       cannot meet, the settle window orders them
two events at the controller                one is accepted per cycle, the order between tiles
                                            is free
counter write and increment                 the counter is cleared and the increment survives,
                                            it reads 1
W1C clear and a set of the same bit         the bit stays set
LOG_POP and a push                          both happen, a push to a full log is accepted when
                                            the head is popped in the same cycle
OVERFLOW clear and a dropped push           OVERFLOW stays set
CONFIG and a running tile                   free, the new values apply from the cycle the CONFIG
                                            reaches the tile, a stall stretch already under way
                                            keeps the limit it started with
write of CAP, WEIGHT, AGE_LIMIT or PERIOD   free, takes effect within a few cycles, and nothing
and a decision in progress                  in flight is aborted
==========================================  ====================================================

The rules of the mission port, the polarity map, the commands and the events
are model-checked at three words of one bit by the protocol models in
``model/`` (``make model``), which the design document describes.
