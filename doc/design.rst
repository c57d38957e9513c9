Osier-MBIST design
==================

Osier-MBIST puts one test tile in front of every SRAM array and one controller
in the middle. A tile runs TRSMarch on its own array, using the idle cycles of
that array's mission port, and keeps every word readable through a polarity map
while part of the array is complemented. The controller decides which arrays
run, counts the results and holds the APB4 registers. A registered tree carries
commands down to the tiles and events back up. This document describes the RTL
for a designer who maintains it. What the block does at its ports and registers
is given in the interface specification (``doc/interface.rst``), which decides
wherever this document and the RTL disagree.

::

            APB4 --> obm_apb_regs --> obm_scheduler --> START / ABORT / CONFIG
   irq[7:0] <------- obm_results <------------------------- events
                        obm_ctrl           | ^
                                 obm_net (obm_net_node per level)
                                           | ^
                            obm_leaf of tile k
                                           | ^
   tile k:  obm_march_seq --test port--> obm_wrapper --> obm_sram_1rw
               |   ^ raw data, tagged        ^   |
               v   |                         |   +--> mission read data
            obm_signature             mission port (req, we, addr, wdata, ready)

There is one clock. Every flop has a synchronous active-low reset, and the
control state of every unit is reset. Datapath registers that are qualified by a
valid flag (the fetched word, command payloads, event payloads) are not reset.
The test side resets on ``bist_rst_ni``. The wrapper of array k, which holds the
map and the mission pipeline, resets on ``mission_rst_ni[k]`` alone.

Units
-----

===============  =========  ==================================================
Module           Instances  Job
===============  =========  ==================================================
obm_wrapper      per array  mission pass-through, polarity map, slot
                            arbitration, forced slots, fetch tracking
obm_sram_1rw     per array  one-port RAM, generic model or ASAP7 macros
obm_march_seq    per array  TRSMarch elements, abort, restore, events
obm_signature    per array  MISR, reference, pair compare, fail capture
obm_leaf         per array  command decode, tile configuration, event slice
obm_tile         per array  wrapper, RAM, sequencer, signature and leaf
obm_net          one        tree of obm_net_node, one register per level
obm_scheduler    one        due bits, timers, decisions, commands
obm_results      one        array status, counters, interrupts, fail log
obm_apb_regs     one        APB4 slave and register storage
obm_ctrl         one        scheduler, results and registers
obm_top          one        flat ports, tiles, tree and controller
===============  =========  ==================================================

Assertions live in bound checker modules (``obm_<unit>_chk.sv``), one per unit,
so the units themselves carry no SVA. Shared types, the register offsets and
the stride table are in ``obm_pkg``. The MISR polynomials are in
``obm_misr_pkg``, which ``scripts/gen_misr_table.py`` writes.

obm_wrapper
~~~~~~~~~~~

The wrapper decides the owner of the RAM in every cycle. A mission access is
accepted when ``m_req_i`` and ``m_ready_o`` are high, and it goes to the RAM
pins in the same cycle through a two-way select. The test operation is granted
in every other cycle, unless the mission reset is asserted. ``m_ready_o`` is the
flop ``ready_q`` gated with the reset input, so it depends on no mission input of
the same cycle. ``ready_q`` is low in the first cycle after a mission reset and
in a forced slot.

The map is three registers: ``b_q`` (0 to DEPTH, BW bits), ``p_low_q`` and
``p_high_q``. The polarity of the mission address comes from one compare with
``b_q`` and selects the XOR of write data in the request cycle. For reads it is
registered (``m_rpol_q``) and applied to the RAM output in the next cycle, so the
read path adds one XOR after the RAM clock-to-output.

A write-back is legal when the fetch is live, its data have been captured, the
address matches the fetch and the address is the step edge of the requested
direction (``up_addr`` or ``down_addr``, which include the re-anchor of a uniform
map). A legal write-back writes ``~fetched_q`` and steps the map in the same
cycle. An illegal one is granted but the RAM is not enabled, ``wb_refused``
pulses and the checker fires. The step logic makes the result canonical
directly: stepping up into B = DEPTH sets both polarities equal, and stepping
down into B = 0 likewise.

During a restore (``map.reorg``) with a dirty map, a mission write to
``edge_addr`` is an edge write. It stores wdata without the polarity XOR and
steps the map exactly like a write-back. The dirty term matters, because the
sequencer still signals reorganization in the cycle in which it finds the map
clean.

Fetch tracking holds the address of the last fetch read, a live flag and a full
flag. The full flag is set when the fetched data return one cycle after the
grant, and ``fetched_q`` captures them. A mission write to the live address, an
edge write, the write-back itself, a mission reset and the sequencer's ``drop``
clear the live flag. ``fetched_q`` has no reset because the flags qualify it.

The forced-slot logic (``g_forced``) counts consecutive cycles in which the test
operation waits, holds a 5-bit spacing counter loaded with 31 at each forced
slot and in mission reset, and a flag that records a cycle with ``m_req_i`` low
since the last forced slot. When all three allow it, ``ready_q`` is cleared for
the next cycle. With FORCED_SLOT_EN = 0 the block is left out and the
configuration inputs are tied off.

obm_sram_1rw and its ASAP7 mapping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``obm_sram_1rw`` is a one-port RAM with one cycle of read latency and no write
mask. A read loads the output register and a write leaves it alone. The file
list chooses the implementation. ``rtl/obm_ram_generic.f`` gives the generic
model used by lint, elab and most tests. ``syn/obm_ram_asap7.f`` gives the ASAP7
mapping in ``syn/asap7/obm_sram_1rw.sv``, with the project's own simulation
models of the fakeram7 macros it uses.

The ASAP7 mapping keeps arrays of up to 4,096 bits in flops, because the flow
refuses larger memories. Larger arrays are built from banks and slices of one
fakeram7 geometry. At elaboration the mapping picks, from seven candidate
macros, the geometry with the smallest total footprint (halo included) and then
the fewest instances, with at most 16 banks. The bank of the last read is
registered to select the output, so a banked array adds a mux after the macro
clock-to-output on the mission read path. The testbenches replace the module
with a fault-injecting model of the same name.

obm_march_seq
~~~~~~~~~~~~~

The sequencer has seven states:

===========  =================================================================
State        Meaning
===========  =================================================================
ST_INIT      first cycle after bist reset, decides RESTORING
ST_IDLE      no run, waits for START
ST_RUN       runs the elements, one operation offered per cycle
ST_LAST      last read granted, waits one cycle for its data
ST_HALT      one cycle after an abort, drops pending work and checks the map
ST_REORG     restores the map at the edge, optionally with a waiting START
ST_REPORT    holds the terminal event until the leaf takes it
===========  =================================================================

A run is a position (element, phase, word) and an operation register. The
operation of the current position is in ``cur_op_q`` and the position after it
is precomputed in ``next_pos_q``, so a grant only moves the next one in and the
grant path is a select. Phases within a word are PH_READ, PH_EXTRA (the
extended read of scan2), PH_FETCH, PH_GAP and PH_WRITE. PH_GAP offers nothing
and moves on by itself, which is the cycle in which the wrapper registers the
fetched word. Each read carries a tag (fetch, compress, last word, signature
id) that the wrapper returns with the data, so the signature unit needs no
knowledge of the element order.

The run is active from its first grant (``active_q``). Abort causes are taken in
priority order: a mission write while active, then ABORT, then the stall
watchdog. A mission reset overrides everything and sends ABORTED at once. An
abort goes through ST_HALT, which pulses ``drop`` to the wrapper and ``stop`` to
the signature unit, then to ST_REORG if the map is dirty. The last read of M6
moves the run to ST_LAST before any abort is looked at, so ABORT is ignored
from that cycle on.

In ST_REORG the fetch address is ``map.edge_addr`` itself, taken from the
wrapper's registers in the cycle it is offered. Once granted, the address and
direction are held for the write-back. A ``fetch_kill`` in the gap or while the
write-back waits sends the restore back to the fetch. When the map is clean the
state either starts the waiting run or reports ABORTED. A START that reaches
ST_REORG without a waiting START becomes one, which covers a START overtaking
a RESTORING. The stall watchdog here ends the period with PARKED.

The stall counter reloads from STALL_LIMIT in every cycle in which nothing
waits, and counts down while the offered operation is not granted, so it fires
on the STALL_LIMIT-th waiting cycle. A limit of 0 never reaches 1, which turns
the watchdog off. The event register is loaded with RESTORING in ST_INIT or
with the terminal event in ST_REPORT, and DONE is held back while the signature
unit is still comparing.

obm_signature
~~~~~~~~~~~~~

The signature unit watches the wrapper's read return. A tagged compress read
updates the MISR (shift, feedback with the polynomial of WIDTH, XOR of the
possibly inverted data), and the last word of a signature closes it. Closing
reloads the seed, loads the reference for S1, S2, S3, S4, S5 and S6, and
registers the difference with the reference for a compare point. The OR over
the registered difference is taken one cycle later, which keeps the 144-bit
reduction out of the MISR cycle. A mismatch sets its fail mask bit, and the first
failing pair keeps the lowest failing index. ``sig.start`` seeds everything at
each START and ``sig.stop`` freezes the unit at an abort, so data still in
flight are ignored. ``sig.busy`` covers the compare in progress, which holds
DONE back. With EXTENDED_EN = 0 the B compares are never made.

obm_leaf and obm_tile
~~~~~~~~~~~~~~~~~~~~~

The leaf registers the command from its parent node and decodes START and ABORT
for its own array number into one-cycle pulses. The array number is compared as
the command is registered, so each leaf keeps one match flop instead of the 7-bit
array field. It comes in on the tile port ``array_id_i``, tied to a constant by
``obm_top``, rather than as a parameter. Synthesis folds the constant either way,
and tiles of one shape then elaborate to one module, which keeps simulation builds
of 128 arrays small. CONFIG is a broadcast that loads the tile configuration
(force enable, FORCE_WAIT, STALL_LIMIT), which resets to the register defaults.
The leaf's one-entry event slice takes the sequencer's event when empty, and its
ready comes from the full flag. The array index is stamped on the event as it
leaves the slice, so it is a tie-off rather than seven flops.

``obm_tile`` only connects the wrapper, the RAM, the sequencer, the signature
unit and the leaf through their interfaces (``obm_test_if``, ``obm_map_if``,
``obm_sig_if``, ``obm_leaf_if`` and ``obm_tile_cfg_if``).

obm_net
~~~~~~~

The tree is built level by level from ``obm_net_node`` with RADIX children per
node, ``obm_tree_levels(NUM_ARRAYS, RADIX)`` levels deep. Commands are
registered once per node and are never stalled. Events go up through a
round-robin merge at each node. Every child input has a one-entry skid slot and
a registered ready, and the node output is a register, so a node forwards one
event per cycle. The controller always accepts at the root, which makes the
event path non-blocking, and commands never wait for events, so the tree cannot
deadlock.

obm_scheduler
~~~~~~~~~~~~~

The scheduler keeps the due and in-flight bits of every array, the in-flight
count and one count per domain. Events are decoded at the root: a RESTORING
marks its array, a terminal event clears it, and PARKED or ABORTED for a mission
write or a stall sets the due bit again. The RESTORING decode still skips an
array that is in flight or started in the same cycle, although the settle window
rules out both. A settle counter blocks decisions for ``SETTLE_CYCLES`` cycles
after reset, which obm_ctrl sets to the length of the settle window given in
the interface specification (Settle window). A prescaler and eight period
timers set due bits on expiry.

Each domain count is as wide as the largest domain of the build needs, because a
count never exceeds the arrays of its domain, and the checker compares every count
with the in-flight bits of its arrays. A domain to which the build maps no array
keeps a zero count, a zero charge and a zero pass, so its adders and multiplier
are left out. It is never eligible, and its registers still read and write as
specified. At 4 arrays this takes the controller from about 35,900 to about
25,300 cells (``make synth``, reduced build kept per unit).

Domain selection is in ``obm_sched_select``. Stride and charge are registers, the
charge being stride times the domain's in-flight count, so the 48-bit pass adder
starts from flops and a weight change is followed without extra logic. Two
three-stage minimum trees (``obm_sched_min``) run every cycle. One ranks the
eligible domains by a key of aged flag, pass, round-robin rank and index, so
its minimum is the winner. An aged domain enters the key with a pass of 0, so
aged domains are chosen round-robin whatever their passes. The other finds the reference, the lowest pass among
domains that are eligible or have arrays in flight, which drives the clamp, the
offset and the raise of a returning domain. A domain that rejoins during an
offset waits (``raise_wait_q``) until the offset has passed through the
pipeline.

A decision moves through DEC_IDLE, DEC_PICK and DEC_ISSUE. DEC_PICK chooses the
first available array above the domain's pointer, or the first of the domain.
DEC_ISSUE checks every condition again and fires only when no ABORT or CONFIG
is waiting and no RESTORING arrives in that cycle. After each decision five
blank cycles let the minimum trees see the new state. A terminal event starts the
same five blank cycles, because the freed slot would otherwise start a decision
before the trees see that the array's domain is eligible again. A domain whose only
array had just ended would then lose every such decision. The command register
sends ABORT first (lowest array of the abort set, which fills on a falling
enable of an in-flight array), then CONFIG, then START.

obm_results
~~~~~~~~~~~

The results unit registers the event taken at the root and the START command,
then updates per-array status flops, the 24 domain counters, the interrupt
status and the fail log in the next cycle. Counters saturate, and a clear in
the same cycle as an increment leaves 1. An interrupt set wins over its clear.
``obm_fail_log`` is a FIFO of FAIL_LOG_DEPTH entries that pops before it pushes,
so a full log with a pop takes the push, and its sticky overflow wins over a
clear. The timestamp counter starts at 0 after bist reset and stamps each
event with its arrival cycle at the root.

obm_apb_regs
~~~~~~~~~~~~

The APB4 slave captures the address in the setup cycle and decodes it from a
flop, so the read mux gets a whole cycle. The first access cycle performs the
write or samples the read data, and ``pready_o`` rises in the second, giving one
wait state. ``pready_o`` and ``pslverr_o`` are gated with the reset. Writes need
PPROT[0] set. Software strobes (counter clear, interrupt clear, overflow clear,
log pop, due set) are registered one-cycle pulses to the results unit and the
scheduler. Writes to SLOT_CFG and STALL_LIMIT raise ``config_send``.

obm_ctrl and obm_top
~~~~~~~~~~~~~~~~~~~~

``obm_ctrl`` holds the scheduler, the results unit and the registers, ties the
root of the tree to them and accepts every event. ``obm_top`` has the flat ports,
slices the mission buses per array, zeroes read data above each array's width
and instantiates one tile per array, the tree and the controller.

Timing
------

The clock is 384 MHz (2.604 ns). The mission request path is an address compare
with B, the write-data XOR and the two-way select to the RAM pins. The mission
read path is the RAM clock-to-output, the bank select of a banked macro array
and one XOR. The MISR update is RAM output, XOR, XOR, and the compare OR tree
is registered behind it. The scheduler's pass adders start from registered
charges, and both eight-way minimums take three stages.

The constraints (syn/constraint.sdc) give every port a separate minimum and
maximum delay. The budgets are fractions of the period:

===================================  ===========  ===========
Ports                                Max delay    Min delay
===================================  ===========  ===========
``bist_rst_ni``, ``mission_rst_ni``  20 % in      5 % in
APB inputs                           50 % in      5 % in
mission inputs                       40 % in      5 % in
APB outputs and ``irq_o``            50 % out     0
mission outputs                      50 % out     0
===================================  ===========  ===========

The reset budget is 20 % because both resets must come from a synchronizer flop
in the clock domain, so they arrive early in the cycle. PREADY is gated by the
bist reset in the same cycle, and a 50 % reset budget left that path 148 ps
short after global routing. Before placement the resets are not timed, because
their nets are buffered only at placement (syn/report_timing.tcl sets a false
path from them for that report alone).

The layout flow (syn/config_pnr.mk) repairs hold to a margin of 25 ps rather than
to zero. Hold is repaired after clock-tree synthesis and after global routing,
on estimated parasitics, and a routed run still missed hold by 12 ps at the fast
corner on register-to-macro write-data paths, which no later step repairs. The
margin covers that shift.

Deep arrays are built from banks of fakeram7 macros. The mapping gates the
chip enable, the write enable and the word address per bank, so no mission
input drives one net to every macro of an array. A macro ignores its write
enable and address while its chip enable is low, so the gating changes nothing
else.

Wrapper proofs
--------------

``make formal`` proves the wrapper with SymbiYosys. The harness
(formal/obm_wrapper_formal.sv) contains the wrapper and a RAM whose contents
start arbitrary. The mission inputs, the mission reset, the whole test side
(legal or illegal operations with any tag), ``map.reorg``, ``map.drop`` and the
slot configuration are free. A shadow of every word is loaded from the RAM
during each mission reset and follows every accepted mission write. Nothing is
checked before the first mission reset. For the progress property a restore
driver can take the test side. It fetches the edge, waits one cycle and writes
the word back.

=====================  ===========================================================
Property               Statement
=====================  ===========================================================
p_raw_is_true_xor_pol  every raw word is its true value XOR P(a), in any map state
p_clean_is_true        with a clean map every word holds its last mission-written
                       value
p_read_true            every mission read returns the last mission-written value
p_read_once            exactly one read return for each accepted read
p_map_canonical        0 < B < DEPTH exactly when P_low differs from P_high
p_port_exclusive       the RAM serves the mission or the test, never both
p_test_write_legal     a test write is a legal step and stores the complement of
                       the stored word
p_restore_bound        with the driver restoring and the mission idle, a dirty map
                       is clean within 3 x DEPTH cycles
=====================  ===========================================================

Three helper invariants make the induction close. A live fetch holds the stored
word, the driver's fetch is the wrapper's fetch of the edge, and three cycles are
spent on each complemented word. Cover traces reach a complemented read, a
write-back, an edge write, a refused write-back and a restore of exactly
3 x DEPTH cycles, so the bound is tight. The same properties run in Verilator as
temporal assertions under random traffic (``make test-formal_sim`` and
``make test-formal_sim_fetch``).

==============  =====================  ============  ===========================  ======
Task            Size                   Engine        Depth                        Result
==============  =====================  ============  ===========================  ======
prove_forced    8 words, 4 bits        smtbmc yices  k-induction 8 (closes at 3)  pass
prove_unforced  same, no forced slots  smtbmc yices  k-induction 8 (closes at 3)  pass
prove_odd       6 words, 4 bits        smtbmc yices  k-induction 8 (closes at 3)  pass
prove_refusal   8 words, 4 bits        smtbmc yices  k-induction 8                pass
pdr_forced      8 words, 4 bits        abc pdr       unbounded                    pass
cover_forced    8 words, 4 bits        smtbmc yices  cover 56, last hit 50        pass
==============  =====================  ============  ===========================  ======

The proofs leave out sizes other than 8 x 4 and 6 x 4, a progress bound under
mission traffic or forced slots, and addresses at or above DEPTH, which an
assumption excludes because they are a usage error.

Protocol model
--------------

Two Murphi models check the ordering of mission accesses against the test's
fetch and write-back. ``make model`` builds them with rumur, compiles the
checkers with ``cc -O2 -mcx16``, runs each with a limit of five minutes and
fails on an error, a deadlock or an unmet cover. Idle fields are undefined so
that states do not multiply.

================  ===============  ======  ========  ======
Model             Size             States  Time      Result
================  ===============  ======  ========  ======
obm_tile_msg      3 words, 1 bit   48,960  3 s       pass
obm_wrapper_pipe  3 words, 1 bit   10,046  5 s       pass
================  ===============  ======  ========  ======

``obm_tile_msg`` is a model of messages. Mission reads and writes, fetches,
write-backs with their map step, edge writes, START, ABORT, the events, both
resets, the stall watchdog and the scheduler's side of one array are atomic
rules, with FIFOs of two commands and two events. A command or event that the
receiving state does not expect is an error. It checks that every mission read
is true, that the map is clean and every word true at each terminal event, that
a fault-free array never fails (a signature is the word-ordered list of its read
bits, which is exact for the model's size), that the controller's in-flight
bit and the tile agree, that a terminal event never arrives for an array that
is not in flight, and that the array can always leave flight and clean its map.
It leaves out timing, forced slots, several arrays, the cap and the pass
arithmetic, and it replaces the settle window by the condition it must
guarantee: no START before the tile's RESTORING has arrived.

``obm_wrapper_pipe`` is the wrapper's pipeline, cycle by cycle. One rule is one
clock with every choice of inputs: mission idle, read or write of any word and
value, mission reset, bist reset, a forced slot, START in either mode, ABORT and
the stall limit. It holds the map, the RAM output register, the registered read
polarity, the fetch address with its live and pending flags, the fetched word
and a sequencer that offers the real operation order, including the gap cycle
before each write-back. It checks every mission read against the last written
value, the canonical map, that a live fetch always holds the current raw word,
that no write-back is ever refused, that the map is clean and true when a run or
restore ends, and that a restore finishes within 3 x DEPTH + 1 cycles once the
mission stops accessing the port. The forced slot is abstracted to "the test
may get a slot", without its counters, and the signature is left out.

Counterexamples
~~~~~~~~~~~~~~~

Each fix below is a switch in its model. ``make -C model counterexamples`` turns
each one off and shows the error it then finds.

* EDGE_NEEDS_DIRTY: without the dirty term, a run aborted in M1 scan1 enters
  reorganization with a clean map, and a mission write to word 0 in that cycle
  steps the map, so word 0 reads complemented.
* FETCH_FOLLOWS_EDGE: with the restore fetch held at its first address, an edge
  write during the wait moves the map, the stale fetch is granted and its
  write-back is refused, after which the restore never ends.
* SETTLE_WINDOW: with no settle window, a START issued after a bist reset meets
  the ABORTED of the restore that a mission reset cut short, the controller
  takes that event as the terminal of the new run, and the run's own event
  arrives for an array that is not in flight.
