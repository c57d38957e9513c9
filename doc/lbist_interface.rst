Logic BIST block interface
==========================

The logic BIST block tests the logic of one processor core (the core under
test) in the field, between the core's mission tasks. It takes the core from
the system with a four-phase handshake, loads the core's internal scan chains
with stimulus, gives capture pulses at speed, compacts the responses into a
signature, compares the signature with expected values, and gives the core back
after a reset. One decompressor drives many short chains from a small ring
generator, and one compactor folds their outputs into a MISR. In pseudo-random
mode the ring runs free from a seed. In deterministic mode it expands
compressed patterns that arrive on a 32-bit data stream, a few bits per step.

You build it as ``obm_lbist_top`` from ``rtl/obm_lbist.f``, with
``rtl/obm_lbist_chk.f`` for the bound checkers. It has no RTL connection to the
other two blocks of the project. A chip with several cores has one instance per
core. The core's clock gate, its scan-enable buffer tree and its output
isolation cells are outside the block.

All logic runs on ``clk_i``, which never stops. Every reset is synchronous and
active low. Bits are numbered from 0 at the least significant end. "Cycle ``t``
of the session" counts from 0 at the first cycle in which ``test_mode_o`` is
high.

Parameters
----------

============  ===================  ==========================================================
Parameter     Default              Meaning
============  ===================  ==========================================================
NUM_CHAINS    64                   scan chains of the core, 1 to 512
MAX_SHIFT     1024                 longest allowed SHIFT_LEN, 16 to 4,096
RING_W        64                   ring generator length, 32, 64, 96 or 128
MISR_W        64                   MISR length, 32, 64, 96 or 128
NUM_INPUTS    8                    channel bits per step, 1 to 16
NUM_SIGS      8                    expected signatures, 1 to 16
DET_EN        1                    1 builds deterministic mode and the stream unit
DEFAULT_CFG   OBL_DEFAULT_CFG      reset value of CFG to STREAM_TIMEOUT (``obl_cfg_t``)
DEFAULT_SEED  OBL_DEFAULT_SEED     reset value of SEED, low RING_W bits used
DEFAULT_SIGS  OBL_DEFAULT_SIGS     reset values of EXP_SIG, low MISR_W bits of each used
DEFAULT_MASK  OBL_DEFAULT_MASK     reset value of MASK, low NUM_CHAINS bits used
============  ===================  ==========================================================

The types and defaults are in ``obm_lbist_pkg``. ``M = ceil(NUM_CHAINS / 32)``
is the number of mask words.

Ports of obm_lbist_top
----------------------

=============  ===  ==========  ==================================================================
Port           Dir  Width       Meaning
=============  ===  ==========  ==================================================================
clk_i          in   1           clock
rst_ni         in   1           block reset
psel_i         in   1           APB4 select
penable_i      in   1           APB4 enable
pwrite_i       in   1           APB4 write
paddr_i        in   12          APB4 byte address
pwdata_i       in   32          APB4 write data
pstrb_i        in   4           APB4 write strobes
pprot_i        in   3           APB4 protection
prdata_o       out  32          APB4 read data
pready_o       out  1           APB4 ready
pslverr_o      out  1           APB4 error
irq_o          out  1           interrupt, level, registered
start_i        in   1           a rising edge starts a session
abort_i        in   1           aborts the session in any cycle in which it is high
done_o         out  1           the latest session has ended, until the next starts
pass_o         out  1           the latest session passed, valid while ``done_o`` is high
cut_req_o      out  1           request for the core
cut_ack_i      in   1           the core is quiet and its outputs are isolated
test_mode_o    out  1           core test points and X-bounding on
cut_rst_no     out  1           core reset, active low
cut_clk_en_o   out  1           core clock enable
scan_en_o      out  1           core scan enable
chain_si_o     out  NUM_CHAINS  chain inputs
chain_so_i     in   NUM_CHAINS  chain outputs
pd_valid_i     in   1           pattern stream word valid
pd_ready_o     out  1           pattern stream word taken when valid and ready are high
pd_data_i      in   32          pattern stream word
=============  ===  ==========  ==================================================================

Every output is driven from a register. The four core-side outputs named
under Mission values, ``pready_o`` and ``pd_ready_o`` are also gated by
``rst_ni``, so they are at their mission or idle values from the first cycle of
a block reset. ``pd_ready_o`` and ``pready_o`` never
depend on ``pd_valid_i`` or ``psel_i`` in the same cycle. At DET_EN = 0 the
stream ports are present, ``pd_ready_o`` is 0 and the other two are unused.

The core and its clock
----------------------

The core's flops are clocked at a rising edge of ``clk_i`` when
``cut_clk_en_o`` was high in the cycle that the edge ends. Such a cycle is a
shift pulse when the flops see ``scan_en_o`` high, and a capture pulse
otherwise. At a shift pulse every chain moves one place toward its output.
Chain ``c`` has its own length ``len_c`` of at most SHIFT_LEN flops. Position 0
takes ``chain_si_o[c]`` of the pulse's cycle, and position ``len_c - 1``
drives ``chain_so_i[c]``. The block takes ``chain_so_i`` in the cycle of the
pulse, so the bit that it takes is the one that leaves the chain.

Scan enable may reach the core's far flops some cycles late. The block never
gives a pulse within DEAD_POST cycles after ``scan_en_o`` rises or within
DEAD_PRE cycles after it falls: the cycle in which it changes and the next
DEAD_POST - 1 or DEAD_PRE - 1 cycles are without a pulse. The rule applies to
the latest change only, so after a rise that an abort follows at once, the
DEAD_PRE cycles after the fall decide. You choose DEAD_PRE and DEAD_POST at
least as large as the core's scan-enable delay.

Mission values
~~~~~~~~~~~~~~

Outside a session every core-side output holds its mission value:

=============  =============
Output         Mission value
=============  =============
cut_req_o      0
test_mode_o    0
cut_rst_no     1
cut_clk_en_o   1
scan_en_o      0
chain_si_o     0
=============  =============

In a block reset every core-side output takes its mission value at the first
rising edge of ``clk_i`` and holds it through the reset and the cycle after it.
``scan_en_o``, ``cut_clk_en_o``, ``test_mode_o`` and ``cut_rst_no`` are also
forced by ``rst_ni`` directly, so they hold their mission values from the
first cycle of the reset. A block reset in the middle of a session therefore
hands the core back at once, with its flops holding test data. When ``cut_req_o`` falls without ``done_o``
rising, the system must reset the core.

Session sequence
----------------

A session has the phases of STATUS.PHASE:

========  =====  =====================================================================
Phase     Code   What happens
========  =====  =====================================================================
IDLE      0      no session, every core-side output at its mission value
CHECK     1      one cycle, the configuration is checked
REQUEST   2      ``cut_req_o`` is high, waiting for ``cut_ack_i``
SETTLE    3      ``test_mode_o`` and ``scan_en_o`` high, the core's clock stopped
LOOP      4      the patterns and the final unload
STOP      5      ``scan_en_o`` low and the core's clock stopped for DEAD_PRE cycles
RESET     6      the core's reset, then the settle with ``test_mode_o`` low
RELEASE   7      ``cut_req_o`` low, waiting for ``cut_ack_i`` to fall
========  =====  =====================================================================

Start and check
~~~~~~~~~~~~~~~

A session starts in an IDLE cycle in which ``start_i`` is high after being low
in the cycle before, or in which the start strobe of a CTRL.START write is
present. The start strobe is present in the cycle after the write completes.
``start_i`` is taken as low in every cycle of a block reset, so ``start_i``
tied high starts one session in the first cycle after the reset. Starts in
other phases are ignored. The cycle after the start is CHECK.

CHECK uses the configuration registers as they stand in that cycle, so a
configuration write that completes in the cycle of the start is used. The
session ends with CONFIG_ERROR, without a request, when any of these holds:

* SHIFT_LEN is 0 or above MAX_SHIFT,
* PATTERNS is 0 or above 2^24, or INTERVAL is 0,
* PATTERNS > NUM_SIGS x INTERVAL (more checkpoints than expected signatures),
* CAPTURE is 0 or above 4, DEAD_PRE or DEAD_POST is 0, SHIFT_DIV is 0 or above 16,
* RESET_CYCLES is 0 or SETTLE < DEAD_POST,
* MODE is deterministic and DET_EN is 0,
* MODE is pseudo-random and the low RING_W bits of SEED are all 0.

Handshake
~~~~~~~~~

The request is a four-phase handshake:

1. ``cut_req_o`` rises only in a cycle after one in which ``cut_ack_i`` was
   low. From CHECK the session enters REQUEST, and ``cut_req_o`` rises in the
   first REQUEST cycle that follows a cycle with ``cut_ack_i`` low.
2. The first REQUEST cycle with ``cut_req_o`` and ``cut_ack_i`` both high takes
   the acknowledge. The next cycle is cycle 0 of the session, the first of
   SETTLE.
3. At the end ``cut_req_o`` falls, in the first RELEASE cycle.
4. The session ends in the first RELEASE cycle in which ``cut_ack_i`` is low.
   ``done_o`` rises in the next cycle.

So an acknowledge left over from a withdrawn request is never taken as the
grant of the next session, because the next request waits until it has fallen. REQUEST cycles are counted from 1. When the ACK_TIMEOUT-th
REQUEST cycle (0 disables the limit) does not take the acknowledge, the request
is withdrawn: the next cycle is RELEASE, and the result is ACK_TIMEOUT.

Pattern loop
~~~~~~~~~~~~

SETTLE lasts SETTLE cycles (0 to SETTLE - 1) with ``test_mode_o`` and
``scan_en_o`` high and no pulse. The loop then applies PATTERNS patterns and
the final unload, back to back. Pattern ``k`` is, in order:

1. INIT steps, in deterministic mode only: INIT_STEPS x SHIFT_DIV cycles,
   no pulse, ``scan_en_o`` high.
2. The load: SHIFT_LEN shifts. Each shift takes SHIFT_DIV cycles, with the
   pulse in the last of them. ``chain_si_o`` changes at the first cycle of the
   shift and holds until its last.
3. DEAD_PRE cycles with ``scan_en_o`` low and no pulse. ``scan_en_o`` falls in
   the first.
4. CAPTURE cycles, each a capture pulse.
5. DEAD_POST cycles with ``scan_en_o`` high and no pulse. ``scan_en_o`` rises
   in the first.

Items 3 to 5 are the gap. The final unload after the last pattern is SHIFT_LEN
shifts as in item 2 with ``chain_si_o`` zero. Then the session is in STOP for
DEAD_PRE cycles with ``scan_en_o`` low, then in RESET: RESET_CYCLES cycles with
``cut_rst_no`` low and ``cut_clk_en_o`` high, and SETTLE cycles with
``cut_rst_no`` still low, ``test_mode_o`` low and ``cut_clk_en_o`` high. In the
next cycle every core-side output is back at its mission value, and the session
is in RELEASE. ``chain_si_o`` is zero in RESET, in RELEASE and outside a
session. In the other cycles of SETTLE, LOOP and STOP that are not part of a
load's shift its value has no meaning.

A pattern takes ``T = (I + SHIFT_LEN) x SHIFT_DIV + DEAD_PRE + CAPTURE +
DEAD_POST`` cycles, with ``I = 0`` in pseudo-random mode and ``I =
INIT_STEPS`` in deterministic mode. A session that runs to its end has

``CYCLES = SETTLE + PATTERNS x T + SHIFT_LEN x SHIFT_DIV + DEAD_PRE +
RESET_CYCLES + SETTLE``

cycles from cycle 0 up to and not including the first RELEASE cycle, plus, in
deterministic mode, every cycle in which a step waits for the stream. The first
RELEASE cycle is cycle CYCLES of the session, and the register CYCLES reads
that number. For example a pseudo-random session with SHIFT_LEN 1,024,
SHIFT_DIV 1, DEAD_PRE 2, CAPTURE 2 and DEAD_POST 2 has T = 1,030.

A pattern counts in APPLIED once its last capture pulse has been given, also
when that pulse is in the cycle in which an abort is sampled. ``scan_en_o`` is
low in STOP, RESET and RELEASE.

Checkpoints
~~~~~~~~~~~

The load of pattern 0 shifts out the core's mission state, which is not
compacted. From the load of pattern 1 on, every bit taken from an unmasked
chain enters the MISR. The bits of the load of pattern ``k + 1`` and of the
final unload after pattern ``k = PATTERNS - 1`` are the unload of pattern
``k``.

Checkpoint ``j`` covers the unloads of patterns ``j x INTERVAL`` to
``min((j + 1) x INTERVAL, PATTERNS) - 1``, and there are ``ceil(PATTERNS /
INTERVAL)`` checkpoints. Let ``e`` be the cycle of the last shift pulse of the
last unload that a checkpoint covers. In cycle ``e + 2`` the MISR is compared
with EXP_SIG[j] and cleared, so the next unload starts from zero. The MISR is
also zero at the start of the loop. A checkpoint fails when the two differ.
The first failing checkpoint's index and MISR value are kept in
CHECKPOINTS.FIRST and FAIL_SIG (both 0 while no checkpoint has failed), and CHECKPOINTS.COMPARED and
CHECKPOINTS.FAILED count the checkpoints compared and failed.

With STOP_ON_FAIL set, a failing checkpoint stops the session as an abort
sampled in cycle ``e + 3`` does. The compare of the last checkpoint falls in
STOP or RESET, where a stop has no effect.

A session whose loop ran to its end passes when no checkpoint failed, and fails
otherwise.

Abort, acknowledge lost and stream errors
-----------------------------------------

An abort is ``abort_i`` high in a cycle, or the abort strobe of a CTRL.ABORT
write, which is present in the cycle after the write completes. It is
sampled from CHECK to the end of LOOP, and ignored in IDLE, STOP, RESET and
RELEASE:

==============  ===================================================================
Sampled in      Effect
==============  ===================================================================
CHECK           the session ends with ABORTED without a request, as for a
                configuration error
REQUEST         the request is withdrawn: RELEASE follows in the next cycle. This
                holds also in the cycle that would take the acknowledge.
SETTLE, LOOP    the next cycle is the first of STOP. ``scan_en_o`` is low and no
                pulse is given from it on, then RESET and RELEASE follow as after
                the final unload.
==============  ===================================================================

An abort sampled in cycle ``a`` of the session gives ``CYCLES = a + 1 +
DEAD_PRE + RESET_CYCLES + SETTLE``. An abort in the last cycle of the final
unload ends the session with ABORTED, the same cycles as a normal end and no
compare of the last checkpoint.

The acknowledge is lost when ``cut_ack_i`` is low in a cycle of SETTLE, LOOP,
STOP or RESET. The result is ACK_LOST, and the session skips the core's reset:

==============  ===================================================================
Lost in         Effect
==============  ===================================================================
SETTLE, LOOP    as an abort, the next DEAD_PRE cycles are STOP, then RELEASE
STOP            STOP runs to its end, then RELEASE
RESET           RELEASE in the next cycle
==============  ===================================================================

A stream error (a header mismatch or a starved step, below) is sampled as an
abort in the cycle given below and ends the session with STREAM_ERROR. No
checkpoint is compared after a cycle in which an abort, a lost acknowledge or a
stream error is sampled. A compare due in that very cycle is still made.

When several of these meet, the result is the first cause in time. In one
cycle the order is acknowledge lost, abort, stream error, then a failing
checkpoint under STOP_ON_FAIL. An acknowledge lost after another cause has
stopped the session still skips the reset and sets the result to ACK_LOST.

Results
~~~~~~~

==============  =====  ===========================================================
Result          Code   Meaning
==============  =====  ===========================================================
NONE            0      no session has ended since the block reset
PASSED          1      the loop ran to its end and every checkpoint matched
FAILED          2      a checkpoint failed, and no other cause ended the session
ABORTED         3      an abort
CONFIG_ERROR    4      the configuration check failed
ACK_TIMEOUT     5      no acknowledge within ACK_TIMEOUT cycles
ACK_LOST        6      ``cut_ack_i`` fell during the session
STREAM_ERROR    7      a header mismatch or a starved step
==============  =====  ===========================================================

In the cycle after the session ends, ``done_o`` rises, ``pass_o`` is set when
the result is PASSED, and STATUS.DONE, STATUS.PASS and STATUS.RESULT show the
same. One cycle later IRQ_STATUS bit ``result - 1`` is set and ``irq_o``
follows it, SESSIONS adds 1, FAILS adds 1 on FAILED and ABORTS adds 1 on
ABORTED. ``done_o`` and ``pass_o`` fall, and STATUS.RESULT returns to NONE, in
the CHECK cycle of the next session. APPLIED, CYCLES, CHECKPOINTS and FAIL_SIG
read 0 from the CHECK cycle on, as STATUS.RESULT does, and count while the
session runs. CYCLES is 0 for a session that never reached
SETTLE.

Decompressor
------------

Ring generator
~~~~~~~~~~~~~~

The ring ``r[0..W-1]``, ``W = RING_W``, has the characteristic polynomial
``x^W + p(x)`` of its width. One step with channel bits ``b[0..N-1]``,
``N = NUM_INPUTS``, computes

* ``r'[0] = r[W-1]``,
* ``r'[i] = r[i-1] XOR (p_i AND r[W-1])`` for ``i`` from 1 to W-1,
* then ``r'[inj_j] ^= b[j]`` for each injector ``j``, at ``inj_j =
  floor(j x W / N)``.

=====  =======================================
W      Polynomial
=====  =======================================
32     x^32 + x^7 + x^6 + x^2 + 1
64     x^64 + x^4 + x^3 + x + 1
96     x^96 + x^10 + x^9 + x^6 + 1
128    x^128 + x^7 + x^2 + x + 1
=====  =======================================

Each is the primitive pentanomial of its degree with the lowest middle terms,
taking the second-highest term first.

Phase shifter
~~~~~~~~~~~~~

Chain ``c`` is fed ``PS_c(r) = r[t0] XOR r[t1] XOR r[t2]`` for its three taps.
The taps depend on W and ``c`` only. They are drawn for ``c`` = 0 to 511 in
order from the xorshift32 sequence ``s ^= s << 13; s ^= s >> 17; s ^= s << 5``
(32-bit arithmetic), with ``s`` starting at ``0x9E3779B9 XOR W`` and stepped
before each value is taken. A triple takes the next values of ``s mod W`` in
order, skipping a value already in the
triple. A triple is dropped, and the next one drawn, when the chain's sequence
would be that of an earlier chain shifted by fewer than 4,096 steps either way:
with ``v`` the taps as a row vector and ``A`` the ring step, that is when ``v
A^k`` equals an earlier chain's vector, or ``v`` equals an earlier chain's
``u A^k``, for some ``k`` from 1 to 4,095 (or ``v`` equals ``u``). In row-vector
form one step is ``v' = (v >> 1) OR (parity(v AND p) << (W - 1))``.

``scripts/gen_lbist_taps.py`` draws the tables into
``rtl/obm_lbist_taps_pkg.sv`` and checks every pair again. The first taps at W
= 64 are chain 0 (29, 50, 34), chain 1 (60, 57, 51) and chain 2 (29, 38, 48).

Stimulus
~~~~~~~~

In pseudo-random mode the ring holds SEED at the first shift of pattern 0 and
steps once per shift of every load, with no injection, across patterns. The
final unload does not step it. With ``r_n`` the ring before the ``n``-th load
shift of the session, counted from 0, the shift puts ``PS_c(r_n)`` into chain
``c``.

In deterministic mode the ring is 0 before the first step of every pattern. It
steps once per init step and once per load shift, each step with its own
channel bits from the stream. A load shift puts ``PS_c`` of the ring as it is
before that shift's step into chain ``c``. The channel bits of the last load
shift reach no chain.

After the load a chain of length ``len_c`` holds the last ``len_c`` bits put
into it, the last one at position 0.

Compactor and MISR
------------------

A chain is masked in an unload when its mask bit is 1. In pseudo-random mode,
and for a deterministic record without a mask, the static MASK applies. The
MISR input bit ``i`` is the XOR of the unmasked chains ``c`` with ``c mod
MISR_W = i``. One MISR step with input ``d`` computes ``m'[0] = m[W-1] XOR
d[0]`` and ``m'[i] = m[i-1] XOR (p_i AND m[W-1]) XOR d[i]``, with ``W =
MISR_W`` and its polynomial from the table above. The MISR steps once for every
shift of every compacted unload.

Chain mask rule
~~~~~~~~~~~~~~~

A flop that captures an unknown value (an unknown source) makes the signature
change from session to session. The mask of every unload must cover every
chain that holds an unknown source. With CAPTURE above 1, an unknown value
captured on one pulse reaches other flops on the later pulses, so the mask must
also cover every chain that holds a flop that an unknown source reaches through
the core's capture logic within CAPTURE - 1 pulses. A flop is reached in one
pulse when the source is an input of its capture logic, whether or not the
value can change the flop's value.

Pattern stream
--------------

In deterministic mode every pattern ``k`` is one record of 32-bit words, in
order:

1. a header word,
2. when the header's mask flag is set, M mask words, chain ``c`` at word
   ``floor(c / 32)`` bit ``c mod 32``, 1 masks the chain in the unload of
   pattern ``k``, bits at and above NUM_CHAINS ignored,
3. ``D = ceil((INIT_STEPS + SHIFT_LEN) x NUM_INPUTS / 32)`` data words.

=======  ==========================================================
Bits     Header field
=======  ==========================================================
31:24    marker 0xB1
23:17    reserved, 0
16       mask flag
15:0     ``k mod 65536``
=======  ==========================================================

A header whose marker, reserved bits or pattern number differ is a header
mismatch. The data words hold the channel bits of the pattern's steps from bit
0 of the first word up: bit ``j`` of step ``s`` (init steps first, then load
shifts) is stream bit ``s x NUM_INPUTS + j``, at word ``floor(n / 32)`` bit ``n
mod 32`` of the data. The bits after the last step are padding and are
dropped.

The block takes exactly the session's words. ``pd_ready_o`` is low outside a
deterministic session and rises no earlier than the first REQUEST cycle. It is
low after the last word of the last record has been taken, from the cycle in
which the session leaves LOOP, and after a stream error. Words are parsed as
they are taken: a header is checked, mask words go to a queue of two masks and
data words to a data FIFO of ``M + 4`` words. A mismatching header is sampled
as an abort in the cycle after it is taken.

A step that finds fewer than NUM_INPUTS channel bits waits, with
``scan_en_o`` unchanged and no pulse, and the rest of the pattern follows when
the bits are there. Only init steps and load shifts wait. A capture, a gap and
the final unload never wait. A step waits in every cycle in which it is due and
its bits are not there, starting with the cycle in which it would have been
issued (the cycle before its first cycle), and each such cycle moves the rest
of the session one cycle later. When one step has waited STREAM_TIMEOUT cycles
(0 disables it), the starved step is sampled as an abort in its last waiting
cycle, the STREAM_TIMEOUT-th.

Stream rate
~~~~~~~~~~~

A record is ``1 + M' + D`` words, with ``M'`` = M when it carries a mask and 0
otherwise. With ``G = DEAD_PRE + CAPTURE + DEAD_POST``, no step waits when all
of these hold:

* the source can offer the words of record ``k`` at one word per cycle from the
  first cycle of the load of pattern ``k - 1`` (from the first REQUEST cycle
  for record 0), which averages one record per pattern period,
* a record is no longer than a pattern at SHIFT_DIV 1, ``1 + M' + D <=
  INIT_STEPS + SHIFT_LEN + G``,
* ``SHIFT_LEN + G >= M + 4``, so the header and mask words of the next record
  fit behind the data of the current one,
* SETTLE is at least ``M + 4``.

A source slower than this lengthens a pattern by the cycles its steps wait, and
loses nothing.

Registers
---------

The APB4 port is 32 bits wide with a 12-bit byte address.

=========  =================================================================
Access     Meaning
=========  =================================================================
RO         read only, writes are ignored without error
RW         read and write
CFG        read and write while no session runs, a write in a session gets
           PSLVERR and changes nothing
W1C        a written 1 clears the bit
WO         write only, reads return 0
RC         read only, 32 bits saturating, any write with a nonzero PSTRB
           clears the whole counter
=========  =================================================================

A session runs from its CHECK cycle to its last RELEASE cycle (STATUS.BUSY).

APB4 transfers
~~~~~~~~~~~~~~

Every transfer takes exactly one wait state. ``pready_o`` is low in the first
access-phase cycle and high in the second. A read returns the register's value
in the first access-phase cycle, one cycle before ``pready_o`` is high. A write
takes effect at the end of the second access-phase cycle. ``pready_o`` is low in every cycle of a block
reset. ``pslverr_o`` is raised with ``pready_o`` for an address that no
register occupies (including ``paddr_i[1:0]`` not 0, and SEED, FAIL_SIG, MASK
and EXP_SIG words beyond the build's widths and counts), for a write with
``pprot_i[0]`` = 0, and for a write to a CFG register while a session runs. A
transfer with an error reads 0 and writes nothing. A byte whose strobe is low
is not written. W1C bits act only within strobed bytes. CTRL acts when
``pstrb_i[0]`` is high.

Register map
~~~~~~~~~~~~

======  ==============  ======  ======  ==============  ==========================================
Offset  Register        Bits    Access  Reset           Field
======  ==============  ======  ======  ==============  ==========================================
0x000   ID              31:0    RO      0x4F424C31      block identifier
0x004   CAPS0           9:0     RO      NUM_CHAINS      NUM_CHAINS (512 reads as 0x200)
\                       15      RO      DET_EN          DET_EN
\                       20:16   RO      NUM_INPUTS      NUM_INPUTS
\                       28:24   RO      NUM_SIGS        NUM_SIGS
0x008   CAPS1           12:0    RO      MAX_SHIFT       MAX_SHIFT
\                       23:16   RO      RING_W          RING_W
\                       31:24   RO      MISR_W          MISR_W (128 reads as 0x80)
0x00C   CTRL            0       WO      0               START
\                       1       WO      0               ABORT
0x010   STATUS          0       RO      0               BUSY
\                       1       RO      0               DONE, as ``done_o``
\                       2       RO      0               PASS, as ``pass_o``
\                       6:4     RO      0               PHASE
\                       10:8    RO      0               RESULT of the latest session
0x014   CFG             0       CFG     DEFAULT_CFG     MODE: 0 pseudo-random, 1 deterministic
\                       1       CFG                     STOP_ON_FAIL
\                       6:4     CFG                     CAPTURE, capture pulses
\                       11:8    CFG                     DEAD_PRE
\                       15:12   CFG                     DEAD_POST
\                       20:16   CFG                     SHIFT_DIV, cycles per shift
\                       27:24   CFG                     INIT_STEPS
0x018   SHIFT_LEN       12:0    CFG     DEFAULT_CFG     shifts per load, the longest chain
0x01C   PATTERNS        24:0    CFG     DEFAULT_CFG     patterns per session
0x020   INTERVAL        24:0    CFG     DEFAULT_CFG     patterns per checkpoint
0x024   TIMING          7:0     CFG     DEFAULT_CFG     SETTLE
\                       15:8    CFG                     RESET_CYCLES
\                       31:16   CFG                     ACK_TIMEOUT, 0 disables
0x028   STREAM_TIMEOUT  15:0    CFG     DEFAULT_CFG     wait limit of one step, 0 disables
0x02C   IRQ_STATUS      6:0     W1C     0               bit ``r - 1`` for result ``r``: PASSED,
                                                        FAILED, ABORTED, CONFIG_ERROR,
                                                        ACK_TIMEOUT, ACK_LOST, STREAM_ERROR
0x030   IRQ_ENABLE      6:0     RW      0               one enable per IRQ_STATUS bit
0x034   APPLIED         24:0    RO      0               patterns applied
0x038   CYCLES          31:0    RO      0               session cycles, saturating
0x03C   CHECKPOINTS     4:0     RO      0               COMPARED
\                       12:8    RO      0               FAILED
\                       20:16   RO      0               FIRST, index of the first failing one
0x040   SESSIONS        31:0    RC      0               sessions ended
0x044   FAILS           31:0    RC      0               sessions ended FAILED
0x048   ABORTS          31:0    RC      0               sessions ended ABORTED
0x050   SEED            31:0    CFG     DEFAULT_SEED    word ``w`` at 0x050 + 4w, ``w`` < RING_W / 32
0x060   FAIL_SIG        31:0    RO      0               word ``w`` at 0x060 + 4w, ``w`` < MISR_W / 32
0x080   MASK            31:0    CFG     DEFAULT_MASK    word ``w`` at 0x080 + 4w, ``w`` < M, bits
                                                        at and above NUM_CHAINS read 0
0x100   EXP_SIG         31:0    CFG     DEFAULT_SIGS    signature ``s`` word ``w`` at 0x100 + 16s +
                                                        4w, ``s`` < NUM_SIGS, ``w`` < MISR_W / 32
======  ==============  ======  ======  ==============  ==========================================

Unlisted bits read 0. The defaults of ``OBL_DEFAULT_CFG`` are MODE 0,
STOP_ON_FAIL 0, CAPTURE 1, DEAD_PRE 2, DEAD_POST 2, SHIFT_DIV 1, INIT_STEPS 0,
SHIFT_LEN 64, PATTERNS 256, INTERVAL 64, SETTLE 8, RESET_CYCLES 8, ACK_TIMEOUT
1,024 and STREAM_TIMEOUT 1,024. With DEFAULT_SIGS set to the signatures of the
core, ``start_i`` alone runs a power-on self test and ``pass_o`` gives its
outcome.

Interrupt
---------

``irq_o`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is 1.

Resets
------

``rst_ni`` resets every register, counter and state of the block to the values
above, whatever the phase. The words held in the stream's data FIFO and mask
queue are not reset, because their valid state is, and no word is read before a
session writes it. The core-side outputs return to their mission values
as given under Mission values, ``cut_req_o`` falls without ``done_o``, and the system must reset the core and lower ``cut_ack_i`` before
the next session can take the core. No port accepts a transfer while the block
is in reset: ``pready_o`` and ``pd_ready_o`` are low.

When requests meet
------------------

==============================================  ==================================================
Requests in one cycle                           Outcome
==============================================  ==================================================
``start_i`` rise and the CTRL.START strobe      one session starts
start in a cycle where a session runs           ignored, also in the last RELEASE cycle. A start
                                                in the cycle in which ``done_o`` rises is taken.
a configuration write completing in the start   the write is taken and the session uses it
cycle
configuration write in CHECK or later           PSLVERR, nothing changes
abort and the acknowledge in REQUEST            the abort wins, the request is withdrawn and the
                                                result is ABORTED
ACK_TIMEOUT reached and the acknowledge         the acknowledge wins
abort in the last cycle of the final unload     ABORTED, no compare of the last checkpoint
abort and acknowledge lost                      ACK_LOST
abort, stream error or failing checkpoint       the order above: lost, abort, stream error,
                                                checkpoint
W1C clear and a set of the same IRQ bit         the bit stays set
counter write and increment                     the counter is cleared and the increment
                                                survives, it reads 1
abort in STOP, RESET or RELEASE                 ignored
==============================================  ==================================================
