Repair block interface
======================

The repair block finds a repair for each failing SRAM instance from the fail
records of a memory BIST engine, keeps the chip's repairs in a one-time
programmable fuse array, and loads them into the memories' redundancy at every
power-up. It is a companion of the transparent BIST block and can be used
without it. It needs no file of that block except the RAM wrapper
``obm_sram_1rw``.

You build it as ``obm_repair_top`` from ``rtl/obm_repair.f`` and a RAM list
(``rtl/obm_ram_generic.f`` for simulation). One ``obm_repair_segment`` is
placed beside each memory. It drives the memory's spare row and spare IO pins
and sits on the serial repair chain that starts and ends at the block.

All logic runs on ``clk_i``. Every reset is synchronous and active low. Bits
are numbered from 0 at the least significant end, and a field written
``[h:l]`` is packed with bit ``l`` lowest.

Memories and spares
-------------------

A build describes each memory ``k`` below ``NUM_MEMS`` by one entry of the
``GEOM`` parameter (type ``obr_geom_t`` of ``obm_repair_pkg``):

==============  ============  ===========================================================
Field           Range         Meaning
==============  ============  ===========================================================
depth           64 to 16,384  words, a multiple of row_mux
width           8 to 144      bits per word
row_mux         1, 2, 4, 8    words per physical row
spare_rows      0 to 2        spare rows
spare_ios       0 to 2        spare IOs
==============  ============  ===========================================================

A word address ``a`` lies in physical row ``a >> log2(row_mux)``. A spare row
replaces one physical row, every cell of it, the cells of the spare IOs in that
row included. A spare IO replaces one bit position of every word that no spare
row takes. ``ROWS = depth / row_mux``. ``RB = max(1, ceil(log2(ROWS)))`` and
``IB = ceil(log2(width))`` are the address widths of the memory's spare
registers.

Spares of one kind are numbered from 0 and are used in index order. When two
enabled spares of one kind name the same row or IO, the memory takes the one
with the higher index. So a spare that itself fails is replaced by the next.

Parameters
----------

===========  ==================  =================================================
Parameter    Default             Meaning
===========  ==================  =================================================
NUM_MEMS     8                   memories, 1 to 128
GEOM         OBR_DEFAULT_GEOM    geometry table, 1,024 x 32, row_mux 4, two spares
                                 of each kind
NUM_SLOTS    8                   analysis slots, 1 to 16
FUSE_WORDS   256                 fuse words, 16 to 1,024, a power of two
CHAIN_DIV    4                   cycles per chain shift, 1 to 16
===========  ==================  =================================================

``MAX_W`` is the widest memory of the build, at least 8. ``FAW`` is
``log2(FUSE_WORDS)``. ``L`` is the chain length, the sum of the segment lengths
given below.

Ports of obm_repair_top
-----------------------

=================  ===  ========  =====================================================
Port               Dir  Width     Meaning
=================  ===  ========  =====================================================
clk_i              in   1         clock
rst_ni             in   1         block reset
fs_valid_i         in   1         fail record valid
fs_ready_o         out  1         fail record taken when valid and ready are high
fs_kind_i          in   2         record kind: 0 BEGIN, 1 FAIL, 2 END, 3 is invalid
fs_mem_i           in   7         memory number
fs_addr_i          in   14        word address, FAIL only
fs_mask_i          in   MAX_W     failing bits of the word, FAIL only
psel_i             in   1         APB4 select
penable_i          in   1         APB4 enable
pwrite_i           in   1         APB4 write
paddr_i            in   13        APB4 byte address
pwdata_i           in   32        APB4 write data
pstrb_i            in   4         APB4 write strobes
pprot_i            in   3         APB4 protection
prdata_o           out  32        APB4 read data
pready_o           out  1         APB4 ready
pslverr_o          out  1         APB4 error
irq_o              out  1         interrupt, level, high while an enabled cause is set
fuse_addr_o        out  FAW       fuse word address
fuse_read_o        out  1         fuse read strobe
fuse_rdata_i       in   32        fuse word read data
fuse_pgm_o         out  1         fuse program strobe
fuse_bit_o         out  5         bit to program
fuse_supply_o      out  1         program supply enable
pgm_allow_i        in   1         the chip allows fuse programming
chain_so_o         out  1         chain data to segment 0
chain_si_i         in   1         chain data from segment NUM_MEMS-1
chain_shift_o      out  1         shift strobe to every segment
chain_capture_o    out  1         capture strobe to every segment
chain_update_o     out  1         update strobe to every segment
repair_ready_o     out  1         the first load after a block reset has ended
=================  ===  ========  =====================================================

``fs_ready_o`` is driven from registered state and ``rst_ni`` only. It never
depends on ``fs_valid_i`` or the record in the same cycle.

Ports of obm_repair_segment
---------------------------

The segment takes the geometry of its memory as parameters ``DEPTH``,
``WIDTH``, ``ROW_MUX``, ``SPARE_ROWS`` and ``SPARE_IOS``.

=================  ===  ========  =====================================================
Port               Dir  Width     Meaning
=================  ===  ========  =====================================================
clk_i              in   1         clock
rst_ni             in   1         the memory's own power-on reset
chain_si_i         in   1         chain data in
chain_so_o         out  1         chain data out, the last bit of the shift stage
shift_i            in   1         shift strobe
capture_i          in   1         capture strobe
update_i           in   1         update strobe
loaded_o           out  1         the active stage has been written by an update
row_en_o           out  2         spare row enables
row_addr_o         out  2 x 14    spare row addresses, ``[i*14 +: 14]`` for spare i
io_en_o            out  2         spare IO enables
io_addr_o          out  2 x 8     spare IO numbers, ``[i*8 +: 8]`` for spare i
=================  ===  ========  =====================================================

Outputs of spares that the memory does not have are 0, and address bits at and
above ``RB`` or ``IB`` are 0. The outputs come from the active stage only, so
they never change during a shift.

The shift stage ``S`` has ``1 + SPARE_ROWS x (1 + RB) + SPARE_IOS x (1 + IB)``
bits. ``S[0]`` drives ``chain_so_o``. Its layout from ``S[0]`` upward is:

* the loaded flag,
* for each spare row ``i`` in index order, its enable and then its address,
  lowest bit first,
* for each spare IO ``i`` in index order, its enable and then its IO number,
  lowest bit first.

At a rising edge of ``clk_i``, in order of precedence:

==========================  =============================================================
Condition                   Effect
==========================  =============================================================
``rst_ni`` low              shift stage, active stage and loaded flag cleared
``update_i`` high           active stage takes the enables and addresses of ``S``, the
                            loaded flag is set (``S[0]`` is ignored)
``capture_i`` high          ``S`` takes the loaded flag and the active stage
``shift_i`` high            ``S`` shifts down by one, ``S[0]`` leaves, ``chain_si_i``
                            enters at the top
==========================  =============================================================

Only one of the three strobes is high in a cycle. The segment's reset must be
released before the block's reset.

The repair chain
----------------

The chain runs from ``chain_so_o`` through segment 0, 1 and on to segment
``NUM_MEMS-1``, whose ``chain_so_o`` returns to ``chain_si_i``. Each strobe is
high for one cycle, and every strobe is low in every cycle in which ``rst_ni``
is low, from power-up on, before any clock edge. A shift takes place at the
rising edge at the end of its strobe cycle. At that edge every segment samples
its ``chain_si_i``, and the block samples ``chain_si_i`` as the bit shifted
out. Any two strobes, of any kind, are at least ``CHAIN_DIV`` cycles apart, so
every path from one segment to the next, and from the last segment to
``chain_si_i``, can be constrained as a multicycle path of ``CHAIN_DIV``
cycles. Within a pass each shift comes exactly ``CHAIN_DIV`` cycles after the
one before. A shift comes later only while a table-window read holds the table
port, or next to a segment of fewer than four bits. In the first pass of a
boot, the shift that moves out the last bit of a segment comes at least five
cycles after the shift that moved out the last bit of the segment before (four
at ``CHAIN_DIV`` 1), so at ``CHAIN_DIV`` 4 the shift of a one-bit segment comes
one cycle late. At ``CHAIN_DIV`` 1 a shift that leaves a one-bit segment can
also come one cycle late. At ``CHAIN_DIV`` 1 the shifts of a pass fall in
consecutive cycles otherwise, and ``chain_shift_o`` stays high through them.

``chain_so_o`` is set at least two cycles before the edge that ends its shift
strobe. At ``CHAIN_DIV`` 2 it is set at the edge that ends the shift before,
which is exactly two cycles ahead. At ``CHAIN_DIV`` 1 the rule cannot hold,
because the bit must not change before the edge that ends the shift before.
There ``chain_so_o`` is set one cycle before the edge that ends its strobe, and
it changes only in a cycle in which ``chain_shift_o`` is high. The path from
``chain_so_o`` to segment 0 is then a single-cycle path.

The bits shifted out of the chain come from segment ``NUM_MEMS-1`` first, each
segment from ``S[0]`` upward. The bits shifted in arrive in the same order, so
the first bit shifted in of ``L`` bits ends in ``S[0]`` of segment
``NUM_MEMS-1``.

The marker is ``0xB2``, shifted lowest bit first.

A chain load is two passes of ``L + 8`` shifts each:

1. Capture. Shift in the 8 marker bits and then ``L`` zeros. The first ``L``
   bits out are the captured chain image. Bits ``L+1`` to ``L+8`` out must equal
   the marker.
2. Shift in the 8 marker bits and then the new image. The first ``L`` bits out
   must be 0, and bits ``L+1`` to ``L+8`` must equal the marker. Then update.

A chain that is broken, stuck, held in reset, or longer or shorter than ``L``
fails a check. If the first pass fails, the second pass and the update are
skipped. If the second pass fails, the update is skipped. Either way
ERR_STATUS.CHAIN_PASS1 or CHAIN_PASS2 and IRQ_STATUS.CHAIN are set.

In the image, the enable and address of a spare come from the table row, the
address truncated to ``RB`` or ``IB`` bits, and the loaded flag position is 0.

Fail stream
-----------

A record is taken in a cycle where ``fs_valid_i`` and ``fs_ready_o`` are both
high. Once ``fs_valid_i`` is high, the record and ``fs_valid_i`` must be held
until the record is taken. A BIST engine sends BEGIN for a memory before its first FAIL record, one
FAIL record per failing read with the failing bits set in ``fs_mask_i``, and
END after the last. ``fs_addr_i`` and ``fs_mask_i`` are ignored for BEGIN and
END. A FAIL with an empty mask is taken and has no effect. Records of several
memories can be interleaved.

``fs_ready_o`` is low:

* while ``rst_ni`` is low,
* from the cycle after a CHAIN_LOAD or PROGRAM command is accepted until the
  operation ends, and from the block reset until the boot ends,
* while a CLEAR command waits for the records already taken,
* for at most one cycle for each BEGIN and each END that is taken, and for one
  cycle when a table-window read takes the table port ahead of them,
* while a BEGIN waits for an END still in the pipeline (below).

A stream of FAIL records is taken at one per cycle.

Analysis
~~~~~~~~

BEGIN opens one of ``NUM_SLOTS`` analysis slots for the memory and reads its
table row. The spares in the row split three ways:

* a spare that is enabled and in the memory does not cover its row or IO in
  the new analysis, because a fail there comes from the spare itself,
* a spare that is enabled and not in the memory (a load is pending) is
  pre-allocated and covers its row or IO,
* a spare above the highest enabled index of its kind is free. A spare below
  it that is not enabled is not free.

The slot runs six sub-analyzers, one for each order of the letters R, R, C, C:

=====  =====
Order  Letters
=====  =====
0      R R C C
1      R C R C
2      R C C R
3      C R R C
4      C R C R
5      C C R R
=====  =====

Each sub-analyzer holds its position in its order (0 to 4), the rows and IOs
it has allocated and a failed flag. For each FAIL record of the memory, a
sub-analyzer that has not failed does this:

1. If the record's row is covered by a pre-allocated or allocated row, stop.
2. Remove the failing bits whose IO is covered by a pre-allocated or allocated
   IO.
3. While failing bits are left, take the letter at its position and move the
   position on. R allocates the next free spare row for the record's row and
   stops. C allocates the next free spare IO for the lowest failing bit left
   and removes that bit. If the position is already 4, or the letter's kind has
   no free spare left, the sub-analyzer fails.

At END the slot's result is the sub-analyzer that has not failed with the
fewest allocated spares, the lowest order among equals. The row is written
back with its old spares unchanged and the result's spares added, each with
enable 1, its row or IO, in-memory 0 and fused 0. When every sub-analyzer has
failed, the memory is unrepairable, its old spares are kept and nothing is
added. The state of the written row is:

===================================================  ======================
Row after END                                        State
===================================================  ======================
every sub-analyzer failed                            UNREPAIRABLE
an enabled spare is not in the memory                PENDING
every enabled spare is in the memory, at least one   LOADED
no spare enabled                                     CLEAN
===================================================  ======================

Each END adds 1 to ANALYSES, and an unrepairable one adds 1 to UNREPAIRABLE
and sets IRQ_STATUS.UNREPAIRABLE. The slot is then free. Once STATUS.SLOTS has
counted the END's slot down, a table-window read returns the END's result.
SLOTS also counts every BEGIN that will open a slot, from the cycle after it
is taken until its slot opens, so it does not read 0 while a BEGIN waits for an
END. A BEGIN that is dropped with STREAM_BEGIN_OPEN or STREAM_BEGIN_FULL can be
counted until it is dropped.

END frees its slot as soon as it is looked up, into a closing state. A BEGIN
for that memory, or a BEGIN that finds no free slot while a slot is closing,
waits until that END's table write has been issued, and then goes on as usual.
It waits either with ``fs_ready_o`` low or after it has been taken, inside the
analyzer, and never for more than 8 cycles. A BEGIN right after END of the same memory therefore
sees END's result. Between memories the order of a BEGIN read and an END write
is free.

Stream errors
~~~~~~~~~~~~~

A record that breaks a rule below is dropped. It sets its ERR_STATUS bit and
IRQ_STATUS.STREAM, adds 1 to STREAM_ERRORS, and never stalls the stream. The
rules are tested in this order, and only the first that applies counts:

==================  ==========================================================
Error bit           Record
==================  ==========================================================
STREAM_RANGE        kind 3, a memory at or above NUM_MEMS, a FAIL with an
                    address at or above depth, or a FAIL with a mask bit at or
                    above the memory's width
STREAM_BEGIN_OPEN   BEGIN for a memory that has an open slot
STREAM_BEGIN_FULL   BEGIN when every slot is open and none is closing
STREAM_NO_SLOT      FAIL or END for a memory with no open slot (a closing slot
                    is not open)
==================  ==========================================================

A BEGIN_OPEN leaves the open slot as it was.

Repair table
------------

The table has one row per memory (type ``obr_row_t``) in a one-port RAM. A
spare entry holds an enable, an address (the row, or the IO number in its low
8 bits), an in-memory flag (the spare has reached the memory's active stage
through an update) and a fused flag (a committed fuse record names this spare
and this address). The state is one of NOT_ANALYZED (0), CLEAN (1), PENDING
(2), LOADED (3) and UNREPAIRABLE (4).

The port takes one access per cycle. When several users want it in the same
cycle, it goes to the first of:

1. a table-window read that has already waited one cycle,
2. the analyzer,
3. a table-window read,
4. the loader.

The loader's long operations never run while a slot is open, so only the first
three users meet in practice.

Fuse array
----------

The fuse macro holds FUSE_WORDS words of 32 bits, all 0 when blank. A
programmed bit reads 1. Each repair is one word:

=======  ==========  ==================================================
Bits     Field       Meaning
=======  ==========  ==================================================
1:0      kind        1 spare row, 2 spare IO
8:2      mem         memory number
9        index       spare index
23:10    addr        row, or IO number
29:24    check       SEC-DED check bits
31:30    commit      commit bits, blown last
=======  ==========  ==================================================

The check bits protect bits 23:0 with a Hamming code and an overall parity.
Place the 24 data bits in the positions 1 to 29 that are not powers of two,
data bit 0 at position 3 and upward. Check bit ``c[i]``, for ``i`` from 0 to 4,
is the XOR of the data bits whose position has bit ``i`` set. ``check[4:0]`` is
``c``, and ``check[5]`` is the XOR of the 24 data bits and ``c``.

A word is read as follows:

* all 32 bits 0: blank,
* commit bits 0 and some other bit 1: uncommitted, never used,
* a commit bit 1: the syndrome ``s`` is ``c`` computed from the read data XOR
  the read ``check[4:0]``, and ``p`` is the XOR of bits 29:0. ``s = 0`` and
  ``p = 0`` is a clean record. ``p = 1`` is a single error, corrected at
  position ``s`` (a check bit when ``s`` is 0 or a power of two), and
  uncorrectable when ``s`` is above 29. ``s`` not 0 with ``p = 0`` is
  uncorrectable.

A committed, correctable record is valid when its kind is 1 or 2, its memory
is below NUM_MEMS, its index is below the memory's spare count of that kind,
and its address is below ROWS or width. Blank, uncommitted, uncorrectable and
invalid words are skipped, and no word ends the list. Of two valid records for
the same spare, the later word wins.

Records are appended after the highest non-blank word. STATUS.FUSE_NEXT gives
that word, FUSE_WORDS when the array is full.

Fuse macro timing
~~~~~~~~~~~~~~~~~

FUSE_TIME0 and FUSE_TIME1 give the timing in cycles. A zero READ, SETUP, HOLD,
GAP or PULSE field acts as 1. RETRY can be 0, which gives no extra round.
Outside the windows below, ``fuse_read_o``, ``fuse_pgm_o`` and
``fuse_supply_o`` are low.

A read of word ``w`` sets ``fuse_addr_o`` to ``w`` one cycle before
``fuse_read_o`` rises. The strobe is high for READ cycles, and
``fuse_rdata_i`` is sampled at the rising edge that ends the last of them.
``fuse_addr_o`` holds ``w`` for one more cycle after the strobe falls. A read
of one word takes READ + 2 cycles, 14 at the reset value.

A program pulse of bit ``b`` of word ``w``:

1. ``fuse_addr_o`` = ``w`` and ``fuse_bit_o`` = ``b`` one cycle before the
   supply rises, held until one cycle after it falls.
2. ``fuse_supply_o`` rises, and ``fuse_pgm_o`` rises SETUP cycles later.
3. ``fuse_pgm_o`` is high for PULSE cycles.
4. ``fuse_supply_o`` falls HOLD cycles after ``fuse_pgm_o`` falls.
5. GAP cycles pass before the supply rises again or a read strobe rises.

``fuse_read_o`` is never high while ``fuse_supply_o`` is high. A completed
pulse blows its bit, unless the cell is faulty.

``fuse_read_o``, ``fuse_pgm_o`` and ``fuse_supply_o`` are low in every cycle
in which ``rst_ni`` is low, from power-up on, before any clock edge. A block
reset therefore ends a pulse early. ``fuse_pgm_o`` and ``fuse_supply_o`` fall
together in the cycle in which ``rst_ni`` falls. This is an aborted pulse,
after which the bit may or may not have blown. The word was not
committed, so it is never loaded.

Programming one record
~~~~~~~~~~~~~~~~~~~~~~

The record goes to word ``w`` = FUSE_NEXT:

1. If ``w`` = FUSE_WORDS, programming stops with PGM_FULL.
2. Read ``w``. If it is not blank, FUSE_NEXT moves to ``w + 1`` and
   programming stops with PGM_NOT_BLANK.
3. Pulse each bit of 29:0 that is 1 in the encoded word, in increasing order.
4. Read ``w`` back. Pulse again each bit that should be 1 and reads 0, and read
   back, up to RETRY times.
5. If bits 29:0 still differ, the word is left uncommitted, VERIFY_FAILS adds
   1, FUSE_NEXT moves to ``w + 1`` and the record starts again at step 1.
6. Pulse bit 30 and then bit 31, and read back. While neither reads 1, pulse
   both again and read back, up to RETRY times. If neither reads 1, go on as in
   step 5.
7. The record is committed. RECORDS adds 1, FUSE_NEXT moves to ``w + 1`` and
   the spare's fused flag is set in the table.

``pgm_allow_i`` is sampled before each pulse. If it is low, no pulse is given,
FUSE_NEXT moves to ``w + 1`` and programming stops with PGM_DENIED.

Loader operations
-----------------

The loader runs one long operation at a time and reports it in STATUS.STATE:
BOOT (0), IDLE (1), CHAIN_LOAD (2) and PROGRAM (3). At the end of each it sets
IRQ_STATUS.DONE.

Boot
~~~~

A boot starts when ``rst_ni`` is released and runs by itself:

1. Chain pass 1. For each memory whose captured loaded flag is 1, every spare
   enabled in the captured active stage enters its row with in-memory 1 and
   fused 0. These spares are said to come from a loaded segment. Every other spare is
   disabled, and every state is NOT_ANALYZED. If the marker check fails, every
   row is written empty instead and passes 2 and the update are skipped.
2. Read every fuse word from 0 upward. For each valid record, if the spare
   came from a loaded segment in step 1, its address is kept and the fused
   flag is set when the record's address equals it and cleared otherwise.
   Any other spare takes the record: enable 1, the record's address, in-memory
   0, fused 1. FUSE_NEXT becomes the word after the highest non-blank word.
3. Chain pass 2 with the image of the table, then update.
4. Every enabled spare is marked in-memory, and each row's state becomes
   LOADED if a spare is enabled and stays NOT_ANALYZED otherwise. When step 3
   was skipped or failed, in-memory flags are left as they are, and a row with
   an enabled spare that is not in-memory becomes PENDING.
5. ``repair_ready_o`` rises and stays high until the next block reset.
   CHAIN_LOADS adds 1 when the update was made.

A memory whose segment was loaded keeps the repair it has, and only memories
that lost power take the fuse image. At 128 memories a boot takes fewer than
56,000 cycles at the reset timing and CHAIN_DIV 4.

Commands
~~~~~~~~

Software writes CMD with one bit set. The command is judged in the cycle of
the write:

===========  =========================================================================
Command      Effect
===========  =========================================================================
CHAIN_LOAD   runs chain passes 1 and 2 with the table image and the update. The data
             of pass 1 is not used. Then every enabled spare is marked in-memory and
             every PENDING row becomes LOADED. CHAIN_LOADS adds 1. When a pass fails
             the table is not changed.
PROGRAM      walks the rows from memory 0 upward, each row's spares in the order row
             0, row 1, IO 0, IO 1, and programs one record for every spare that is
             enabled, in the memory and not fused. Spares not yet loaded are not
             programmed. The unlock is used up.
CLEAR        holds the stream, lets the records already taken finish, then frees every
             slot without a result
===========  =========================================================================

A command that is refused changes nothing else. It sets one ERR_STATUS bit and
IRQ_STATUS.COMMAND. The first rule that applies decides the bit:

==============  =========================================================================
Error bit       Refused when
==============  =========================================================================
CMD_MULTI       more than one CMD bit is written as 1
CMD_BUSY        CHAIN_LOAD or PROGRAM while a boot, chain load or program runs
CMD_SLOT_OPEN   CHAIN_LOAD or PROGRAM while a slot is open or closing, a record is in
                the analyzer, or the stream takes a record in the same cycle
CMD_LOCKED      PROGRAM without the unlock
CMD_DENIED      PROGRAM while ``pgm_allow_i`` is low
==============  =========================================================================

CLEAR is never refused, and is a no-op when no slot is open.

Programming stops early with one error bit and IRQ_STATUS.PROGRAM set on
PGM_FULL, PGM_NOT_BLANK or PGM_DENIED. Records already committed stay.

Unlock
~~~~~~

Writing 0xC0DEF05E to UNLOCK arms the unlock. Writing any other value to
UNLOCK disarms it. Every write to CMD that completes without an error disarms
it after the command has been judged, so one unlock allows one PROGRAM command.
This includes a CMD write with partial strobes, which carries no command. A
transfer with an error disarms nothing. STATUS.UNLOCKED shows it.

Registers
---------

The APB4 port is 32 bits wide with a 13-bit byte address. Registers lie at
0x0000 to 0x0FFF and the table window at 0x1000 to 0x1FFF.

=========  =================================================================
Access     Meaning
=========  =================================================================
RO         read only, writes are ignored without error
RW         read and write
W1C        a written 1 clears the bit
WO         write only, reads return 0
RC         read only, 32 bits saturating, any write with a nonzero PSTRB
           clears the whole counter
=========  =================================================================

APB4 transfers
~~~~~~~~~~~~~~

A register transfer takes exactly one wait state. ``pready_o`` is low in the
first access-phase cycle and high in the second. A write takes effect at the
end of the second access-phase cycle, so a following transfer sees it. A read
of the table window takes 2 to 4 wait states. ``pready_o`` is low in every
cycle of a block reset. A transfer under way when the reset is released is
taken up again from its address.

``pslverr_o`` is raised with ``pready_o`` in these cases, and is low otherwise:

* an address that no register occupies, including any address with
  ``paddr_i[1:0]`` not 0,
* a window address of a memory at or above NUM_MEMS or at an offset of 0x14 or
  above within a memory's 32 bytes,
* any write to the table window,
* a write with ``pprot_i[0]`` = 0.

A transfer with an error reads 0 and writes nothing. A byte whose strobe is low
is not written, and W1C bits act only within strobed bytes. A counter clears on
any write with a nonzero PSTRB. CMD and UNLOCK act only when every strobe is
high.

Register map
~~~~~~~~~~~~

======  ==============  ======  ======  ===========  ==============================================
Offset  Register        Bits    Access  Reset        Field
======  ==============  ======  ======  ===========  ==============================================
0x000   ID              31:0    RO      0x4F425231   block identifier
0x004   CAPS            7:0     RO      NUM_MEMS     NUM_MEMS (128 reads as 0x80)
\                       15:8    RO      NUM_SLOTS    NUM_SLOTS
\                       20:16   RO      CHAIN_DIV    CHAIN_DIV
0x008   FUSE_CAPS       15:0    RO      FUSE_WORDS   FUSE_WORDS
0x00C   CHAIN_LEN       15:0    RO      L            chain length in bits
0x010   STATUS          2:0     RO      0            STATE: 0 BOOT, 1 IDLE, 2 CHAIN_LOAD, 3 PROGRAM
\                       3       RO      0            READY, as ``repair_ready_o``
\                       4       RO      0            UNLOCKED
\                       12:8    RO      0            SLOTS, open and closing slots, and BEGINs
                                                     taken that wait for a slot, at most NUM_SLOTS
\                       31:16   RO      0            FUSE_NEXT, valid after the boot
0x014   CMD             0       WO      0            CHAIN_LOAD
\                       1       WO      0            PROGRAM
\                       2       WO      0            CLEAR
0x018   UNLOCK          31:0    WO      0            unlock key
0x01C   IRQ_STATUS      0       W1C     0            DONE, a boot, chain load or program ended
\                       1       W1C     0            UNREPAIRABLE, an analysis ended unrepairable
\                       2       W1C     0            CHAIN, a chain pass failed its check
\                       3       W1C     0            PROGRAM, programming stopped with an error
\                       4       W1C     0            STREAM, a record was dropped
\                       5       W1C     0            COMMAND, a command was refused
0x020   IRQ_ENABLE      5:0     RW      0            one enable per IRQ_STATUS bit
0x024   ERR_STATUS      0       W1C     0            STREAM_BEGIN_OPEN
\                       1       W1C     0            STREAM_BEGIN_FULL
\                       2       W1C     0            STREAM_NO_SLOT
\                       3       W1C     0            STREAM_RANGE
\                       8       W1C     0            CMD_BUSY
\                       9       W1C     0            CMD_SLOT_OPEN
\                       10      W1C     0            CMD_LOCKED
\                       11      W1C     0            CMD_DENIED
\                       12      W1C     0            CMD_MULTI
\                       16      W1C     0            PGM_FULL
\                       17      W1C     0            PGM_NOT_BLANK
\                       18      W1C     0            PGM_DENIED
\                       24      W1C     0            CHAIN_PASS1
\                       25      W1C     0            CHAIN_PASS2
0x028   FUSE_TIME0      7:0     RW      12           READ, read strobe width
\                       15:8    RW      4            SETUP, supply to program strobe
\                       23:16   RW      4            HOLD, program strobe to supply off
\                       31:24   RW      4            GAP, supply off to next supply or read
0x02C   FUSE_TIME1      15:0    RW      64           PULSE, program strobe width
\                       19:16   RW      2            RETRY, extra verify rounds
0x030   ANALYSES        31:0    RC      0            END records that wrote a result
0x034   UNREPAIRABLE    31:0    RC      0            analyses that ended unrepairable
0x038   STREAM_ERRORS   31:0    RC      0            records dropped by a stream error
0x03C   RECORDS         31:0    RC      0            fuse records committed
0x040   VERIFY_FAILS    31:0    RC      0            fuse words left uncommitted by verify
0x044   CHAIN_LOADS     31:0    RC      0            chain loads that ended with an update
======  ==============  ======  ======  ===========  ==============================================

FUSE_TIME0 and FUSE_TIME1 apply from the next read or pulse that starts.

Table window
~~~~~~~~~~~~

Memory ``k`` occupies 32 bytes at 0x1000 + 32k. Each read fetches the row from
the table.

======  ===========  ======  ==============================================
Offset  Word         Bits    Field
======  ===========  ======  ==============================================
0x00    STATE        2:0     row state
0x04    ROW0         13:0    address
\                    29      FUSED
\                    30      IN_MEM
\                    31      EN
0x08    ROW1                 as ROW0, spare row 1
0x0C    IO0                  as ROW0, spare IO 0
0x10    IO1                  as ROW0, spare IO 1
======  ===========  ======  ==============================================

Interrupt
---------

``irq_o`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is 1. It is a
registered output.

Resets
------

==================  =========================================================================
Reset               Effect
==================  =========================================================================
``rst_ni``          every register, counter, slot and pipeline stage of the block, the
                    loader and the fuse controller. A program pulse under way is aborted.
                    A chain shift under way stops, and the segments' active stages are kept.
                    The table RAM is not reset but is rewritten by the boot that follows.
segment ``rst_ni``  that segment's shift stage, active stage and loaded flag
==================  =========================================================================

No port accepts a transfer while the logic behind it is in reset:
``fs_ready_o`` and ``pready_o`` are low.

When requests meet
------------------

==========================================  ====================================================
Requests in one cycle                       Outcome
==========================================  ====================================================
END write and a BEGIN read of one memory    END's write goes first, the BEGIN waits
BEGIN or END and a table-window read        the order of the table-port list above
two records of one memory back to back      each sees the state left by the one before
CMD write and a record taken by the stream  CHAIN_LOAD and PROGRAM are refused (SLOT_OPEN),
                                            CLEAR waits for the record
CMD write while an operation runs           CHAIN_LOAD and PROGRAM refused (BUSY)
counter write and increment                 the counter is cleared and the increment survives,
                                            it reads 1
W1C clear and a set of the same bit         the bit stays set
UNLOCK write and a CMD write                cannot meet, APB takes one transfer at a time
block reset and a program pulse             an aborted pulse, as above
block reset and a chain shift               the shift stops, no update is given
==========================================  ====================================================
