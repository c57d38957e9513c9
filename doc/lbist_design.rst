Logic BIST block design
=======================

The logic BIST block is six units around one sequencer. The sequencer owns the
core-side registers and gives per-cycle step strobes to the decompressor, the
compactor and the stream. The session unit runs the handshake, routes every
stop to the sequencer and compares the MISR at each checkpoint. The register
file holds the configuration and the results. This document describes the RTL
for you as a designer who maintains it. The behaviour at the ports and
registers is given in the Logic BIST block interface document, which decides
wherever the two disagree.

::

   APB4 <--> obm_lbist_apb --cfg--> every unit
                  ^  | ctl
                  |  v
   start_i ---> obm_lbist_session ---cut_req_o        cut_ack_i
   abort_i          |  ^   ^  ^ stream (flush, open, errors)
                seq |  |   |  +------------------------+
                    v  |   | sig                       |
              obm_lbist_seq ------> scan_en_o, cut_clk_en_o, test_mode_o, cut_rst_no
                    | step (seed, clear, step, load, hold, take, unload, mask_next,
                    |       checkpoint, want)
          +---------+----------------+---------------------+
          v                          v                     v
   obm_lbist_decomp           obm_lbist_compact      obm_lbist_stream <-- pd_*
     ring, phase shifter        so register, mask,     parser, mask queue,
     --> chain_si_o             MISR <-- chain_so_i    FIFO, unpacker
          ^                          ^                     |
          +------- chan -------------+----- mask ----------+

Every flop runs on ``clk_i``. Control state has a synchronous active-low reset.
The stream's FIFO words and mask queue entries are data that a valid flag
qualifies, and they are not reset. The four core-side outputs of the
sequencer, ``pd_ready_o`` and ``pready_o`` are gated with ``rst_ni`` after
their registers, so they show the mission or closed value in the first cycle
of a block reset too. ``cut_req_o`` and ``chain_si_o`` are plain registers and
take their mission values at the first edge of the reset.

Units
-----

==================  ==============================================================
Module              Job
==================  ==============================================================
obm_lbist_apb       APB4 slave, configuration, status, interrupt, RC counters
obm_lbist_session   start, configuration check, handshake, stop routing, compare,
                    results, ``done_o`` and ``pass_o``
obm_lbist_seq       SETTLE, LOOP, STOP and RESET, the core-side registers, step
                    strobes, applied, checkpoint and finished
obm_lbist_decomp    ring generator with injectors, phase shifter, ``chain_si_o``
obm_lbist_compact   registered ``chain_so_i``, active mask, XOR fold, MISR
obm_lbist_stream    header check, mask queue, data FIFO, unpacker, starvation
                    count (built only at DET_EN = 1)
==================  ==============================================================

==========  ==========================  ==================================================
Interface   Between                     Transfer
==========  ==========================  ==================================================
cfg_if      register file to every      configuration, seed, static mask, expected
            unit                        signatures, steady while a session runs
ctl_if      register file and session   start and abort strobes one cycle after the
                                        write, busy, phase, done strobe and results
seq_if      session and sequencer       go, stop and lost strobes, applied,
                                        checkpoint, finished, the sequencer's phase
step_if     sequencer to decompressor,  one-cycle strobes that act at the end of
            compactor and stream        their cycle
chan_if     stream to sequencer and     channel bits of the next step with a valid
            decompressor                flag, held until a step takes them
mask_if     stream to compactor         head of the mask queue
sig_if      compactor to session        the MISR, read in the checkpoint cycle
stream_if   session and stream          flush, open, header error and starved strobes
==========  ==========================  ==================================================

At DET_EN = 0 the top level builds no stream and ties ``chan``, ``mask``,
``pd_ready_o`` and both stream error strobes to 0. The shared types, tap tables
and helper functions are in ``obm_lbist_pkg`` and ``obm_lbist_taps_pkg``.

Step strobes
------------

The sequencer registers its strobes from its next state, so every strobe is a
flop output that arrives one cycle ahead of the core-side change it prepares.
A strobe acts at the rising edge that ends its cycle.

===========  ==============================  ======================================
Strobe       Cycle                           Effect at the end of the cycle
===========  ==============================  ======================================
seed         go cycle, pseudo-random mode    ring <= SEED
clear        go cycle, and ``e + 1`` of      ring <= 0
             every load (deterministic)
step         ``t - 1`` of a load shift or    ring steps, with injection in
             an init step                    deterministic mode
load         ``t - 1`` of a load shift       chain inputs <= PS(ring before the step)
hold         ``t`` to ``t + SHIFT_DIV - 2``  chain inputs held, else they become 0
take         every shift pulse               ``chain_so_i`` registered
unload       with take, in a compacted       MISR enable set for the next cycle
             unload
mask_next    ``e + 1`` after every load      active mask <= queue head or MASK
checkpoint   ``e + 2`` after a checkpoint's  MISR shown on ``sig.misr``, then cleared
             last unload, and the go cycle
want         a due step without channel      stream counts the wait
             bits
===========  ==============================  ======================================

Here ``t`` is the first cycle of a shift and ``e`` the cycle of the last shift
pulse of a load or of the final unload. The strobes of the go cycle (seed, the
first clear, and a checkpoint strobe without ``seq.checkpoint``, which clears
the MISR that an earlier stopped session may have left behind) follow
``seq.go`` directly. ``step``, ``load`` and ``want``
are also combinational, because they depend on ``chan.valid`` in the cycle
they are given, and they come from registered state and the stream's
registered valid flag.

Checkpoint pipeline
~~~~~~~~~~~~~~~~~~~

=======  ======================================================================
Cycle    Work
=======  ======================================================================
e        last shift pulse, ``so_q`` takes the last bit, the sequencer arms the
         checkpoint when the interval counter hits or the unload is final
e + 1    MISR takes the last bit with the old mask, ``mask_next`` loads the new
         mask, ``checkpoint_arm_q`` is high
e + 2    ``step.checkpoint`` and ``seq.checkpoint``, the session compares
         ``sig.misr`` with the EXP_SIG entry that ``compared_q`` selects and
         registers the result, the compactor clears the MISR
e + 3    ``mismatch_q`` is sampled as a stop under STOP_ON_FAIL
=======  ======================================================================

A stop or lost acknowledge sampled in ``e`` or ``e + 1`` disarms the
checkpoint, and the session drops every compare after a cycle that sampled a
stop.

obm_lbist_seq
-------------

The sequencer is one state machine with a phase counter and shift and pattern
counters. The phase counter also divides the cycles of an init step or a
shift. A step never overlaps a counted phase (SETTLE, the gap, STOP and
RESET), because every counted phase starts with ``count_load`` and every step
with ``step_start``. Each counter has a registered flag for its last cycle,
computed a cycle ahead (``count_last_q``, ``shift_next_last_q``), so that the
next-state logic reads single flops and never compares a counter in the cycle
it decides.

==================  =============  ===============================================
State               Phase          Work
==================  =============  ===============================================
SEQ_IDLE            IDLE           mission values, waits for go
SEQ_SETTLE          SETTLE         SETTLE cycles, scan enable high, no pulse
SEQ_INIT            LOOP           one init step of SHIFT_DIV cycles
SEQ_WAIT            LOOP           a due step waits for channel bits
SEQ_SHIFT           LOOP           one shift of SHIFT_DIV cycles, pulse in the last
SEQ_DEAD_PRE        LOOP           scan enable low, no pulse
SEQ_CAPTURE         LOOP           capture pulses
SEQ_DEAD_POST       LOOP           scan enable high, no pulse
SEQ_STOP            STOP           DEAD_PRE cycles after the final unload or a stop
SEQ_RESET           RESET          RESET_CYCLES cycles with the core's reset low
SEQ_RESET_SETTLE    RESET          SETTLE cycles with ``test_mode_o`` low
==================  =============  ===============================================

A stop or lost strobe in SETTLE or LOOP sends the next cycle to SEQ_STOP. A
lost strobe is kept in ``lost_q``, so STOP ends in RELEASE without the reset,
and a lost strobe in RESET ends the sequence in the same cycle. The pattern and
interval counters change at the end of a load and their flags a cycle later,
long before the next gap needs them.

The counts themselves are not reset. The pattern, interval, init and shift
counts are loaded in every SEQ_IDLE cycle, which the reset enters, and the
phase counter is loaded at the start of every phase and step. Their flags and
the state are reset.

obm_lbist_decomp
----------------

The ring ``ring_q`` is RING_W flops. The next ring value is the shift with the
polynomial taps and the injected channel bits, with the injector positions
fixed at elaboration. The phase shifter is one 3-input XOR per chain on
constant tap positions. ``chain_si_o`` is a NUM_CHAINS-bit register that loads
the phase shifter on ``load``, keeps its value on ``hold`` and is cleared
otherwise, so it is zero in every cycle that is not part of a load shift.

obm_lbist_compact
-----------------

``so_q`` registers ``chain_so_i`` on ``take`` with the masked chains already
cleared, and ``misr_en_q`` is ``take AND unload`` delayed by one cycle. The
MISR steps at the end of the cycle after the pulse, with ``so_q`` folded to
MISR_W bits (chain ``c`` onto bit ``c mod MISR_W``). The fold is a tree of
``ceil(NUM_CHAINS / MISR_W)`` inputs per bit. Masking the bit as it is taken
gives the same MISR input as masking it a cycle later, because ``mask_next``
never comes in a cycle with ``take``. ``so_q`` is data that ``misr_en_q``
qualifies, and it is not reset.

The active mask is held inverted in ``unmasked_q``, a 1 for every chain that
enters the MISR, because the inverted form maps to fewer cells. It resets to
all ones, so no chain is masked. It moves on ``mask_next`` in ``e + 1``, the
cycle in which the MISR takes the last bit of the previous unload. That bit
was masked in ``e`` with the old mask. In deterministic mode the new mask is
the stream's queue head, else the static MASK.

obm_lbist_stream
----------------

The stream parses each word in the cycle it is taken:

============  ====================================================================
Register      Content
============  ====================================================================
parse_q       HEADER, MASK or DATA
number_q      expected pattern number, ``k mod 65536``
mask_idx_q    mask word of the entry being filled
data_idx_q    data word of the record, compared with the last index
queue_mask_q  two mask entries with valid flags and one-bit pointers
fifo_q        M + 4 data words, each tagged with the last word of its record
buf_q         32 + NUM_INPUTS bits of unpacked channel bits and their count
wait_left_q   cycles the current step may still wait, and the flag of its last
              cycle
ready_q       port open for the next word
============  ====================================================================

A header without a mask flag queues a copy of MASK, so the compactor always
pops one entry per load. A mask word is written straight into the 32 chains
it covers in the entry being filled. The FIFO holds M + 4 words
(``obl_fifo_depth``), the depth on which the stream rate rule of the
interface is based. The unpacker refills from the FIFO head when it holds
NUM_INPUTS bits or fewer, and drops the padding of a record's last word with a
mask derived from the record length.

The record length (``grains_last_q``), the unpacker's count and its insert
positions are counted in grains. A grain is the largest power of two that
divides NUM_INPUTS, for example 8 bits at NUM_INPUTS 8 and 1 bit at
NUM_INPUTS 3. Every step and every record is a whole number of grains, so a
word is inserted at one of ``NUM_INPUTS / grain + 1`` positions instead of
NUM_INPUTS + 1. ``grains_last_q`` is computed from the configuration in
every cycle and is not reset.

``wait_left_q`` reloads STREAM_TIMEOUT in every cycle without ``want``, counts
down in every waiting cycle and stops at zero. It holds 1 in the
STREAM_TIMEOUT-th waiting cycle of a step, which gives the starved strobe, and
``wait_last_q`` flags that value a cycle ahead. A limit of 0 never reaches 1
and disables the strobe.

``pd_ready_o`` is ``ready_q AND stream.open``. The session decodes ``open``
from registers only (its state, its stop flag and the sequencer's phase), so
the port has no path from an input and falls in the first cycle after a
sampled stop.

obm_lbist_session
-----------------

===============  ====================================================================
State            Work
===============  ====================================================================
SESSION_IDLE     takes a rising ``start_i`` or ``ctl.start``, clears the results
SESSION_CHECK    configuration check, ``stream.flush``, ends the session on an abort
                 or a bad configuration, else sets ``req_q`` if ``cut_ack_i`` is low
SESSION_REQUEST  raises ``req_q`` after a cycle with ``cut_ack_i`` low, counts the
                 cycles, gives ``seq.go`` with the acknowledge
SESSION_RUN      routes stops and lost acknowledges, counts cycles and patterns,
                 compares at checkpoints, leaves on ``seq.finished``
SESSION_RELEASE  ``req_q`` low, waits for ``cut_ack_i`` low, then publishes the result
===============  ====================================================================

A session that ends in CHECK (CONFIG_ERROR, or an abort sampled there) goes
back to SESSION_IDLE directly, with ``done_o`` in the next cycle, because it
never raised the request.

=================  ======  ========================================================
Register           Bits    Content
=================  ======  ========================================================
state_q            3       session state
start_prev_q       1       ``start_i`` of the previous cycle, 0 in reset
req_q              1       ``cut_req_o``
stopped_q          1       a stop or lost acknowledge was sampled
lost_q             1       the acknowledge was lost
cause_q            3       result of the first stop, ACK_LOST overrides
mismatch_q         1       the compare of the previous cycle failed
compared_q         5       checkpoints compared, also the next signature index
failed_q           5       checkpoints failed
first_fail_q       5       index of the first failing checkpoint
fail_sig_q         MISR_W  MISR of the first failing checkpoint, not reset
applied_q          25      patterns applied
cycles_q           32      session cycles, saturating, and the REQUEST cycle
done_q, pass_q     2       ``done_o`` and ``pass_o``
done_pulse_q       1       ``ctl.done``
result_q           3       STATUS.RESULT
=================  ======  ========================================================

Stops are routed to ``seq.stop`` or ``seq.lost`` in the cycle they are
sampled. ``seq.lost`` is given once, in the first cycle of SETTLE, LOOP, STOP
or RESET with ``cut_ack_i`` low, and it excludes ``seq.stop`` in that cycle.
``seq.stop`` is given in SETTLE or LOOP for an abort, a stream error or
``mismatch_q`` under STOP_ON_FAIL, in that order of priority for the result.
In REQUEST the same causes withdraw the request, and the acknowledge wins only
over the timeout.

The expected signature is selected from ``cfg.sigs`` by a one-hot AND-OR on
``compared_q`` and compared with ``sig.misr`` in the checkpoint cycle. The
configuration is steady in a session, and ``compared_q`` changes only at a
compare, so the select is settled long before it is used and needs no
register. The CHECK cycle multiplies INTERVAL by the constant NUM_SIGS (shifts
and at most three adds) and compares it with PATTERNS, which avoids a divider.

``cycles_q`` also counts the REQUEST cycles for ACK_TIMEOUT, because CYCLES
only starts at SETTLE. It is 1 in the first REQUEST cycle and is cleared when
the session leaves CHECK or REQUEST, and ``ctl.cycles`` shows 0 while the
session is in REQUEST. ``fail_sig_q`` follows ``sig.misr`` until the first
failing compare and then holds. It is not reset, because ``ctl.fail_sig`` is
gated with ``failed_q != 0``, which the reset and the start clear.

obm_lbist_apb
-------------

The register file captures the address in the setup cycle and answers in the
second access cycle, as the interface requires. The address is held as one-hot
fields: the 64-byte page (``page_q`` for 0x000 to 0x0BC, ``sig_page_q`` for
each four signatures from 0x100), the 16-byte group in the page and the word in
the group, so the select of every register word is an AND of three flops. The
fields are data that ``phase_q`` qualifies and are not reset. The write of the
completing cycle uses the same fields, because the address does not change
until then.

Reads OR every word under its select into ``prdata_q``, which is 0 outside the
completing cycle. An AND-OR of one-hot selects maps to far fewer cells than the
multiplexer trees of indexed reads, because the library has no 2:1
multiplexer. Writes merge the strobed bytes in the completing cycle. A CFG
word takes its bytes only while ``ctl.busy`` is low, and the same cycle raises
PSLVERR for a CFG write while ``ctl.busy`` is high, so a write that completes
in the start cycle is taken.

STATUS.DONE and PASS are decoded from ``ctl.result``, which is NONE from the
CHECK cycle of a session until its done strobe, the cycles in which ``done_o``
is low. STATUS.RESULT is ``ctl.result``. The SESSIONS, FAILS and ABORTS
counters are a three-word array that increments on ``ctl.done``.

Checkers
--------

=======================  ================================================================
Checker                  Asserts
=======================  ================================================================
obm_lbist_session_chk    request rises only after ``cut_ack_i`` low, stays high until
                         RELEASE, no end while ``cut_ack_i`` is high, go only with the
                         acknowledge, phase order, one of go, stop and lost, stops only
                         in SETTLE and LOOP, no compare after a stop, ``done_o`` and
                         ``pass_o`` rules, each result from its own cause, stream window
obm_lbist_top_chk        forced values in every reset cycle and every mission value after
                         it, mission values outside a session and in CHECK, REQUEST and
                         RELEASE, ``chain_si_o`` zero in RESET, ``pd_ready_o`` low before
                         REQUEST
obm_lbist_seq_chk        dead cycles around scan enable edges, phase lengths, strobe
                         order, load one cycle ahead of its shift, no strobe after a
                         stop, session totals of a full loop
obm_lbist_decomp_chk     ring moves only on seed, clear or step, seeded ring never zero,
                         chain inputs held or zero between loads
obm_lbist_compact_chk    enable one cycle after take, MISR cleared after a checkpoint,
                         active mask changes only on ``mask_next``
obm_lbist_stream_chk     record lengths, port closed outside the window and after an
                         error, FIFO and queue bounds, channel bits held until taken
obm_lbist_apb_chk        APB4 rules, one wait state, command strobes, W1C, counters,
                         no configuration change while busy
=======================  ================================================================

The session checker covers every result, an abort in every phase, a lost
acknowledge in every sequencer phase, the timeout with and without the
acknowledge, a stream error stop and a STOP_ON_FAIL stop.

Timing
------

The clock is 384 MHz (2,604 ps) on ASAP7. The paths below are the longest
ones that the structure allows. At 256 chains the worst setup slack after
synthesis is +733 ps, from ``cut_ack_i`` into the sequencer's clock enable
(``make synth-lbist``).

====================================  ================================================
Path                                  Note
====================================  ================================================
CHECK cycle                           25-bit constant multiply, a 30-bit compare and
                                      the other limits into ``state_q``. If it fails
                                      timing, register ``INTERVAL x NUM_SIGS`` while
                                      the block is idle.
checkpoint compare                    NUM_SIGS-way AND-OR of EXP_SIG on ``compared_q``,
                                      then the MISR_W-bit equality with ``sig.misr``
                                      into ``mismatch_q`` and the counters
``abort_i``, ``cut_ack_i`` to the     through the session's stop routing into the
sequencer                             sequencer's next state and every core-side flop
stream error to the sequencer         ``step.want`` and ``wait_last_q`` through
                                      ``starved`` and ``seq.stop`` into the next state
unpacker                              FIFO read of M + 4 words (20 at 512 chains) as
                                      an AND-OR of decoded slots, and an insert
                                      shift of 0 to NUM_INPUTS places in grains
compactor fold                        ``ceil(NUM_CHAINS / MISR_W)`` inputs per MISR
                                      bit (8 at 512 chains), the mask AND is before
                                      ``so_q``
strobe fan-out                        ``take``, ``load``, ``hold`` and ``mask_next``
                                      each enable NUM_CHAINS flops and need a buffer
                                      tree
====================================  ================================================

Flop budget
-----------

The counts are the flops of each kept unit in ``make synth-lbist`` at NUM_CHAINS
256, RING_W and MISR_W 64, NUM_INPUTS 8, NUM_SIGS 8 and DET_EN 1. They add up to
3,333 flops, about 530 (19 %) above the planned 2,800, in 18,571 cells.

==================  =====  ==============================================================
Unit                Flops  Content
==================  =====  ==============================================================
obm_lbist_apb       1,129  EXP_SIG 512, MASK 256, CFG 133, SEED 64, counters 96, read
                           data 32, one-hot address fields 14, transfer, status,
                           strobes and interrupt
obm_lbist_stream    1,056  mask queue 512, FIFO 396 (12 words of 33 bits), unpacker 44,
                           parser 62, record length 11, FIFO and queue control 16,
                           starvation 17
obm_lbist_compact   577    ``so_q`` 256, active mask 256, MISR 64, enable 1
obm_lbist_decomp    320    ``chain_si_o`` 256, ring 64
obm_lbist_session   153    results 140, state 13
obm_lbist_seq       98     pattern and interval counters, shift and phase counter,
                           core-side outputs and strobes, flags, state
total               3,333
==================  =====  ==============================================================

The plan's estimate leaves out the static MASK register (256) and counts about
150 counter flops where the specification's own counters take 168. The EXP_SIG
table and the mask queue hold 31 % of the total and grow with NUM_SIGS x MISR_W
and 2 x NUM_CHAINS. Each further 64 chains add about 480 flops across MASK, the
queue, the FIFO, the compactor and ``chain_si_o``.
