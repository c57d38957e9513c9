Repair block design
===================

The repair block is six units that share one repair table, a RAM of one row per
memory. The analyzer turns the fail stream into rows, the loader moves rows
between the table, the fuse array and the repair chain, and the register file
reads rows through a window. All three reach the table through one arbitrated
port. This document describes the RTL for a designer who maintains it. What
the block does at its ports and registers is given in
``doc/repair_interface.rst``, which decides wherever the two disagree.

::

   fail stream --> obm_repair_analyzer ---- ana --+
                                                  +--> obm_repair_table (one-port RAM)
   APB4 <-------> obm_repair_apb ---------- win --+
                        | ctl                     |
                        v                         |
                  obm_repair_loader ------- ldr --+
                     | fuse       | chain
                     v            v
               obm_fuse_ctrl   obm_repair_chain --> segment 0 --> ... --> segment N-1
                     |                  ^                                      |
                 fuse macro             +------------- chain_si_i -------------+

Every flop runs on ``clk_i`` with a synchronous active-low reset on the control
state. Datapath registers that a valid flag qualifies (records and rows) are not
reset. The segments sit outside the block on the memories' own resets.

Units
-----

========================  ===========  ================================================
Module                    Instances    Job
========================  ===========  ================================================
obm_repair_analyzer       one          fail records, slots, result rows
obm_repair_sub_ana        6            one step of one letter order
obm_repair_mask_group     per 16 bits  first five set bits of a mask group, count
obm_repair_mask_merge     one          first five failing IOs of the whole mask
obm_repair_table          one          port arbiter, table RAM
obm_fuse_ctrl             one          macro pin sequencing, program and verify
obm_repair_secded_*       one each     check bits, syndrome and correction
obm_repair_loader         one          boot, chain load, program, command checks
obm_repair_loader_image   one          chain bit walker, row capture, read-ahead
obm_repair_chain          one          strobe pacing and shift timing
obm_repair_apb            one          APB4 slave, registers, counters, interrupt
obm_repair_segment        per memory   shift and active stages beside the memory
========================  ===========  ================================================

==========  =========================  ====================================================
Interface   Between                    Transfer
==========  =========================  ====================================================
tbl_if      analyzer, register file    request held until its grant in the same cycle, read
            and loader to the table    data valid with ``rvalid`` one cycle after the grant
fuse_if     loader to fuse controller  one read or program, held until a one-cycle done
chain_if    loader to chain unit       capture, shift or update, held until granted, ack after the strobe
ctl_if      every unit                 commands, timing, state, hold, busy, errors, events
==========  =========================  ====================================================

Shared types and geometry helpers are in ``obm_repair_pkg``. The assertions are
in checkers bound from ``rtl/obm_repair_chk.f``, so the units carry no SVA.

obm_repair_analyzer
-------------------

A record passes through a front, four stages and a write register:

========  ===========  ================================================================
Stage     Registers    Work
========  ===========  ================================================================
Front     sk_q         takes a record into lookup, or into the skid while lookup stalls
Lookup    lk_q         range check, tag compare of every slot, lowest free slot, pass,
                       wait or drop, slot state change, group reduction of the mask
Reduce    s2_*         physical row, merge into five IOs and a count, BEGIN's read
State     s3_*         FAIL steps the six sub-analyzers, END chooses the result
Result    s4_*         new table row and its state
Write     wr_*         END's table write, which frees the slot
========  ===========  ================================================================

``ready_q`` is low exactly when the skid register will be full in the next
cycle. ``fs_ready_o`` is that flop gated with ``hold`` and with ``rst_ni``,
because the synchronous reset clears ``ready_q`` only at its first edge.

The lookup stage indexes constant tables of depth, width, row shift and spare
counts built from GEOM. A BEGIN that passes opens the lowest free slot at once,
and an END that passes marks its slot CLOSING, so the next record sees the new
slot state without forwarding. A dropped record leaves in the same cycle and
registers its error bit. Each 16-bit group of the mask gives the positions of
its first five set bits and its count as a thermometer code saturated at six.

The reduce stage holds the row number (address shifted by log2 of row_mux) and
the group results. ``obm_repair_mask_merge`` adds the group counts in a prefix
tree and places element k of group g at output j when the earlier groups hold
j - k bits. The result is the first five failing IOs in increasing order and a
count from 0 to 6, where 6 means more than five.

A BEGIN presents its table read in the reduce stage and leaves the pipeline
when the read is granted. The row arrives in the next cycle (``init_q``) and is
stored in the slot. A spare is free when the memory has it and no spare of its
kind at or above its index is enabled. All six sub-analyzer states start with
the pre-allocated spares (enabled, not in the memory) valid. An enabled spare
that is in the memory is left out, so it covers nothing.

A FAIL in the state stage reads the six states of its slot, steps them and
writes them back at the same edge. The stage never stalls a FAIL, so FAILs run
at one per cycle. Back-to-back FAILs of one memory need no bypass, because the
state is read and written in this stage alone and the next FAIL reads the
updated flops one cycle later. The slot load at ``init_q``
happens while the first FAIL behind the BEGIN is still in the reduce stage, so
a load and a step never meet on one slot.

An END in the state stage picks the order with the fewest new spares among
those that have not failed, the lowest order among equals. The result stage
reads the chosen state from the slot again rather than carrying it, which is
safe because a closing slot takes no more FAILs. It adds the chosen spares that
are free to the row read at BEGIN and sets the state. The write register holds
the row until its grant, then frees the slot and raises ``evt_analysis``.

The write and a BEGIN read share the analyzer's port request. The write goes
first, unless a read has already been presented without a grant, because a
request must not change before its grant. A BEGIN whose memory has a closing
slot, or that finds no free slot while a slot is closing, waits in the lookup
stage while the skid fills and ``fs_ready_o`` falls. The END's write frees the
slot, so the BEGIN's read always comes after it.

The slot count that software reads as STATUS.SLOTS adds to the slots in use a
BEGIN in the lookup stage that passes or waits, and a BEGIN in the skid
register whose memory number is in range, capped at NUM_SLOTS. Without them
the count would read 0 in the cycle after an END's write frees the slot that a
waiting BEGIN of the same memory then takes, and a window read in that cycle
would return the older row. A BEGIN from the skid register that lookup drops
with a stream error leaves the count without a write.

CLEAR lowers ``fs_ready_o`` while a record is in any stage, in the skid
register or at ``init_q``, or is taken in the strobe cycle. ``clear_q`` keeps
the request. When the pipeline is empty, every slot is freed. Closing slots
have written their rows by then, and open slots are dropped without a write.
``ana_busy``, which the loader uses for CMD_SLOT_OPEN, is high while a slot is
in use, the pipeline holds a record or a record is taken.

Sub-analyzer step
~~~~~~~~~~~~~~~~~

Each ``obm_repair_sub_ana`` is combinational, and its parameter ORDER gives the
C positions of its letter order as a 4-bit constant. The state is two rows, two
IOs, their valid bits, a position from 0 to 4 and a failed flag. A row hit
against a valid row ends the step. Otherwise the listed IOs that no valid IO
covers are found, keeping the first two and their count saturated at three.
Then up to three letters are taken. An R takes the lowest free row spare that
is not yet valid and ends the step. A C takes the lowest free IO spare for the
next uncovered IO. Position 4, or no spare left, sets failed.

Three letters are enough because an order has two Cs, and after them only an R
can cover what is left. New spares are the valid spares that are also free, so
pre-allocated spares do not count.

Five reduced IOs and a count saturated at six are exact. At most two spare IOs
exist, so at most two listed IOs are covered. The step needs the first two
uncovered IOs and whether zero, one, two, or three or more are uncovered. With
five or more failing IOs, at least three of the first five are uncovered and
the first two uncovered ones are among them. The step treats the counts 5 and 6
alike. The value 6 tells the checker that the list is not the whole record, so
a step that survives such a record must have covered its row.

Flop budget
~~~~~~~~~~~

The counts below are read from the RTL at NUM_SLOTS 8 and MAX_W 144 (TAW 7,
nine mask groups). They add up to 3,932 flops. ``make synth-repair`` (128
memories of mixed geometry, 8 slots) reports 3,918 flops in the analyzer, well
above the first estimate of about 2,500. The slots hold 80 % of the total.

=============================  =========  ==================================================
Group                          Flops      Content
=============================  =========  ==================================================
sub-analyzer state             52         two rows 30, two IOs 18, position 3, failed 1
slot                           396        six states 312, BEGIN row 71, tag 7, state 2, free 4
8 slots                        3,168
front                          338        skid and lookup records of 167 bits, 4 control
reduce stage                   265        group positions 180, group counts 54, rest 31
state stage                    63         slot, row, five IOs, count, kind, valid
result and write               83         write row 71, slot, choice, flags
table port and events          15         port 9, stream error bits 4, event strobes 2
total                          3,932
=============================  =========  ==================================================

Each further slot adds 396 flops. ``make pnr-repair`` builds with 2 slots, which
keeps the layout under 40,000 cells.

obm_repair_table
----------------

The table is an ``obm_sram_1rw`` of ``max(2, NUM_MEMS)`` rows of 71 bits (a
3-bit state and four 17-bit spares). At 128 memories the ASAP7 mapping builds it
from two banks of three 64x25 macros. The grants are:

* window: ``win.req && (win_waited_q || !ana.req)``,
* analyzer: ``ana.req && !(win.req && win_waited_q)``,
* loader: ``ldr.req && !ana.req && !win.req``.

``win_waited_q`` records a window read that lost in the previous cycle, so a
window read waits one cycle at most and the analyzer can never lock it out. The
loader is last because its long operations run only while the stream is held.

Each user has its own ``rvalid`` one cycle after a granted read. All three
``rdata`` are the RAM output itself, with no hold register, so a user's row is
valid only in its ``rvalid`` cycle and must be taken there. The next read by
any user replaces it. The analyzer loads its slot, the register file its read
data register and the loader its request register or image buffer in that
cycle. A new user that needs the row later must register it itself.

obm_fuse_ctrl
-------------

The controller runs one operation at a time as a phase within a step:

================  ==================================================================
Phase             Work
================  ==================================================================
PH_IDLE           takes a request, latches the word and the encoded target word
PH_LAUNCH         waits out the gap, samples ``pgm_allow_i`` and picks the next bit,
                  or starts the verify read when no bit is left
PH_READ_ADDR      takes READ and RETRY, the read strobe rises at its end
PH_READ_STROBE    READ cycles, ``fuse_rdata_i`` sampled at the last edge
PH_READ_TAIL      address held, the word judged for the step
PH_PULSE_ADDR     takes SETUP, PULSE, HOLD and GAP, the supply rises at its end
PH_PULSE_SETUP    SETUP cycles, then ``fuse_pgm_o`` rises
PH_PULSE_STROBE   PULSE cycles, then ``fuse_pgm_o`` falls
PH_PULSE_HOLD     HOLD cycles, then the supply falls and the gap counter loads
PH_PULSE_TAIL     address and bit held one more cycle
================  ==================================================================

A read runs in STEP_READ and ends with the word's class. A program runs
STEP_BLANK (read, NOT_BLANK if any bit is 1), STEP_DATA (pulse every 1 of bits
29:0 from a pending mask), STEP_DATA_VERIFY, STEP_COMMIT (bits 30 and 31) and
STEP_COMMIT_VERIFY. A data verify that differs loads the mask with the bits
that should be 1 and read 0 and counts a round. A commit verify with both bits
0 pulses both again. ``round_q`` is compared with RETRY, so RETRY 0 gives no
extra round, and is cleared when the data verify passes. The next bit is the lowest
pending one, found by a five-level tree of pairs.

Every timing field is sampled in the address cycle of a read or pulse, the
cycle before its strobe or supply rises, so a register write takes effect from
the next read or pulse. ``pgm_allow_i`` is sampled in PH_LAUNCH, two cycles
before the supply would rise, and when it is low the operation ends DENIED. The gap counter is loaded
with GAP - 1 as the supply falls, and a launch waits until it reads 1 or less.
Because a strobe or supply rises two cycles after launch, the supply stays low
for GAP cycles, or 3 when GAP is smaller. In a boot a word read takes READ + 4
cycles, two more than the pin window, for the done cycle and the next launch.

SEC-DED decoder
~~~~~~~~~~~~~~~

The encoder and decoder share a constant function that gives the Hamming
position of each data bit (3, 5, 6, 7, 9 and upward, skipping powers of two, up
to 29). The decoder is one level of logic between ``raw_q`` and the registered
result. Five XOR trees recompute the Hamming checks, and their XOR with the
stored ``check[4:0]`` is the syndrome. The parity is the XOR of bits 29:0. A
data bit is flipped when the parity is 1 and the syndrome equals its position.
A parity of 1 with a syndrome of 29 or less is corrected. A parity of 1 with a
larger syndrome, or a parity of 0 with a syndrome other than 0, is
uncorrectable.

The controller classifies a word as blank, uncommitted (commit bits 0),
uncorrectable or record. The loader checks kind, memory, index and address.

obm_repair_loader
-----------------

The loader sequences every operation with one step register (``step_q``). Each
of its three ports is driven by one request register, loaded by the active step
and held until taken. The boot runs:

============  ====================================================================
Step          Work
============  ====================================================================
START         capture strobe
PASS1         L + 8 shifts, each segment's captured row written as it completes
CLEAR         only after a marker failure, every row written empty
FUSE          every fuse word read from 0, valid records merged into their rows
PASS2         L + 8 shifts, the image read from the table ahead of the shifts
UPDATE        update strobe
WALK          every row read and written back with its in-memory flags and state
============  ====================================================================

``obm_repair_loader_image`` walks the chain bits in shift order, from segment
NUM_MEMS-1 down and from the loaded flag up, with per-memory constants of the
spares present and their address widths. It advances with each data shift and
queues the field and position of every bit in flight, which come out at their
acknowledges.
The table work overlaps the shifting. In pass 1 the captured bits of a segment
are collected, and the acknowledge of its last bit pushes its row as a table
write while the next shift is issued. The shift that ends a segment is held
back only while the previous row's write still waits for the port, so a row is
never overwritten in the request register. In pass 2 the image keeps the row of
the segment being shifted and reads the next row as soon as its buffer is free.
A row read takes about four cycles from request to swap, and the loaded flag
that starts each segment needs no row, so the read-ahead keeps up with segments
of four bits or more while the port is free. The eight marker bits cover the
first read. Fuse records are merged in parallel with the fuse reads through a
one-entry buffer, and a read is held only while that buffer is full.

A shift takes CHAIN_DIV cycles, a word read READ + 4 and a row of the walk
three. A boot with its two passes therefore takes about
2 x CHAIN_DIV x (L + 8) + (READ + 4) x FUSE_WORDS + 3 x NUM_MEMS cycles. At 128 memories
of 49 chain bits that is 50,240 + 4,096 + 384 = 54,720. ``make
test-repair_boot128`` measures 54,733 cycles at that size, within the
specified 56,000.

A chain load runs START, PASS1 without capture, PASS2, UPDATE and WALK. A
program repeats PGM_READ and PGM_WAIT for each row, PGM_PICK for the lowest
spare that is enabled, in the memory and not fused, PGM_FUSE, and PGM_WRITE of
the row with the fused flag after a committed record. A verify failure retries
the same spare at the next word. Commands are judged in their strobe cycle, and
``hold`` rises in the next cycle.

obm_repair_chain
----------------

The chain unit takes an operation into its pending register while that register
is free and raises the strobe once ``since_q`` allows it. A shift sets
``chain_so_o`` in the cycle it is taken. The pending register is freed as the
strobe rises, so the next request is taken no earlier than the strobe cycle and
its bit changes ``chain_so_o`` at the edge that ends the shift before. Above
CHAIN_DIV 1 the bit is therefore set at least two cycles before the edge that
ends its own strobe. ``chain_si_i`` is sampled at that edge, and the
acknowledge with the sampled bit follows one cycle later. The strobe flops are
gated with ``rst_ni`` on their way out, so the strobes are low from power-up
on. A segment leaves its own reset before the block does and would otherwise
take a random update.

Every strobe restarts ``since_q``, so any two strobes are at least CHAIN_DIV
cycles apart. A request that is waiting when a shift strobe is high is strobed
exactly CHAIN_DIV cycles later. At CHAIN_DIV 1 the pending register is bypassed
and a request is strobed in the cycle after it is taken, because the next bit
cannot change before the edge that ends the current shift. ``chain_so_o`` is
then set one cycle before the edge that ends its strobe.

A request taken in cycle t is strobed in cycle t + 1 at CHAIN_DIV 1 and in
cycle t + 2 or later above it, and is acknowledged in the cycle after its
strobe.

The loader issues the next shift as soon as the chain takes the last one, so
its request is waiting at every strobe, and a pass runs at one shift every
CHAIN_DIV cycles. Up to three shifts lie between issue and acknowledge at
CHAIN_DIV 1. The loader counts issues and acknowledges separately, allows at
most four shifts in flight, and ends a pass at its last acknowledge.
``obm_repair_loader_image`` keeps the walker position of each shift in a
four-entry queue, from which the first pass of a boot collects the bits it
captures.

A shift is held only in three cases. In the first pass of a boot, the shift
that ends a segment waits while the row of the segment before has not yet been
pushed or the table port is taken, so that a row is never overwritten in the
request register. That row is pushed at the acknowledge of the shift that ends
the segment before, so with the port free the shift that ends a segment comes
at least five cycles after that shift, or four at CHAIN_DIV 1. Only a segment of
fewer than four bits can be shifted through in less time. At CHAIN_DIV 4 this
affects only a one-bit segment, whose shift comes one cycle late. In the second
pass, a shift waits for the row of its segment.
At CHAIN_DIV 1, a step out of a one-bit segment waits for one cycle after the
walker enters it, because the walker looks up the next segment's layout a cycle
ahead. With segments of four bits or more and the table port free, no shift is
held.

The pacing exists so that every hop of the chain, from one segment to the next
and from the last segment back to ``chain_si_i``, can be a multicycle path of
CHAIN_DIV cycles. The segments sit beside their memories across the die, and
these wires do not have to close in one cycle. A capture changes every shift
stage at once, so strobes of every kind are paced, not only shifts. The early
``chain_so_o`` gives the hop to segment 0 two cycles at CHAIN_DIV 2 and above,
and one cycle at CHAIN_DIV 1.

A segment holds a shift stage and an active stage of LEN bits each. Bit 0 of
the active stage is the loaded flag, which an update sets, and the spare
outputs are slices of the active stage. A segment of 49 bits is 98 flops.

obm_repair_apb
--------------

=============  =====================================================================
Phase          Work
=============  =====================================================================
PH_IDLE        setup cycle, captures ``paddr_i``
PH_ACCESS      decodes the captured address, samples register read data, registers
               the write and the command, presents a window read
PH_WIN_WAIT    window read that lost the port, granted in this cycle
PH_WIN_DATA    waits for ``rvalid`` and captures the window word
PH_DONE        ``pready_o`` high, the write applied with the data still on the bus
=============  =====================================================================

A register transfer has one wait state. A window read has two, or three when
it loses the port in its first access cycle. PH_IDLE also captures the address
of a transfer already in its access phase, so a transfer under way at the
release of the reset is taken up again. The command strobe and CMD_MULTI are
raised in the PH_DONE cycle, in which the loader judges the command, and the
unlock is disarmed at the end of that cycle.

Checkers
--------

=======================  ================================================================
Checker                  Asserts
=======================  ================================================================
obm_repair_analyzer_chk  record held until taken, ready low in hold and reset, one slot
                         per memory, SLOTS and busy consistent, SLOTS falling only after a
                         write, a clear or a drop, load and step apart, all free after
                         CLEAR, one stream error, port request held, every live
                         sub-analyzer covering its record, position at most 4
obm_repair_table_chk     one grant per cycle and only to a requester, the priority order,
                         window waits one cycle at most, ``rvalid`` one cycle after a read
obm_fuse_ctrl_chk        no read with the supply on, strobe widths and gap as taken the
                         cycle before the rise, address and bit stable, pulses only in a
                         program with ``pgm_allow_i`` high two cycles earlier, DENIED only
                         with it low, done one cycle, operation held, result kinds
obm_repair_loader_chk    one operation at a time, BOOT only after reset, hold while not
                         idle, ready sticky and low in boot, requests held until taken,
                         programming at FUSE_NEXT, which moves only past the word of a
                         program step that ends, one command refusal at a time
obm_repair_chain_chk     one strobe at a time and CHAIN_DIV apart, a waiting shift exactly
                         CHAIN_DIV after the one before, ``chain_so_o`` set two cycles
                         ahead of its edge (one at CHAIN_DIV 1), one ack per strobe
obm_repair_segment_chk   active stage changed only by update or reset, loaded after
                         update, shift stage held without a strobe
obm_repair_apb_chk       APB4 requester rules, ``pready_o`` only in an access phase and low
                         in reset, one wait state per register transfer and 2 to 4 per
                         window read, ``irq_o``, one command strobe in an error-free write
=======================  ================================================================

Timing
------

The clock is 384 MHz (2,604 ps). ``syn/constraint_repair.sdc`` gives the reset
a 20 % input budget, the fail stream 40 % and the other inputs 50 %. Outputs
get 50 %, except the three chain strobes, which leave flops and get 60 % for the
buffer tree that carries them to every segment.

================  ===============  ===============  ==================================
Path              Setup            Hold             Reason
================  ===============  ===============  ==================================
from chain_si_i   CHAIN_DIV        CHAIN_DIV - 1    the last segment changes only at a
                                                    strobe edge, sampled CHAIN_DIV later
to chain_so_o     2                1                set two cycles before the sampling edge
================  ===============  ===============  ==================================

The SDC sets ``chain_div`` to 4 as a literal, so you must change it with the
CHAIN_DIV of the build. At chip level you constrain each hop from a segment's
``chain_so_o`` to the next segment, and from the last segment to
``chain_si_i``, as a multicycle path of CHAIN_DIV cycles, and the hop from the
block to segment 0 as two cycles. At CHAIN_DIV 1 every hop is a single-cycle path
and the multicycle lines must be removed. The strobes stay single-cycle paths.
