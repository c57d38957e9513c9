Design review
=============

The architecture was reviewed before any RTL was written. Each finding below
came with a concrete failing case, and the architecture was changed to remove
it. The last column names the test or run that covers the finding. The test
names are make targets (``make test-<name>``), and the text in parentheses names
the step inside the test. Every test named here passes in ``make test``, and
the Murphi models pass in ``make model``.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A completed run leaves B = 0 with a stale P_low = 1. A mission write in
       the next run's M1 scan1 aborts it, and the restore steps down from word
       B-1, which wraps to the last word or never ends. A stale P_high at
       B = DEPTH after M2 scan2 does the same upward.
     - high
     - The map is kept canonical, so an empty side takes the polarity of the
       full side. One dirty test drives the restore, its end, ABORTED and the
       restart. The wrapper refuses a write-back off the edge.
     - tile_d100_w13 (abort matrix), top_mission (review), wrapper (illegal),
       canonical-map invariant in both Murphi models.
   * - DR-2
     - Saturated reads and a write to word 7 every 8 cycles. The restore
       fetches word 7 in a forced slot, the write cancels the write-back, and
       this repeats for ever, so the array never leaves flight and at a cap of
       1 all testing stops.
     - high
     - During a restore a mission write to the edge word makes the step
       itself. It is stored with the polarity after the step, which is 0, and
       B moves in the same cycle.
     - tile_d100_w13 (DR-2), wrapper (DR-2), top_mission (review).
   * - DR-3
     - A restore holds a fetched write-back for word 0. A one-cycle mission
       reset clears the map, the mission writes word 0 in the first cycle
       after it, and the stale write-back then overwrites the new value.
     - high
     - A mission reset drops every pending test operation in every sequencer
       state, and it kills the live fetch in the wrapper.
     - tile_d100_w13 (DR-3), wrapper (DR-3), top_mission (review), mission
       reset rules of obm_wrapper_pipe.
   * - DR-4
     - With forced slots off, or on a port that never idles, a run is never
       granted a slot. It holds a cap slot for ever without status or
       interrupt.
     - high
     - A STALL_LIMIT watchdog aborts the run with cause stalled, which counts
       toward starvation.
     - tile_d100_w13 (DR-4), top_mission (review).
   * - DR-5
     - A domain period shorter than a run sets the due bit of an array in
       flight and a second START reaches a running tile. Each such pair of
       STARTs with one terminal event leaks a cap slot until nothing starts.
     - high
     - An array in flight is never eligible. Its due bit stays set and is
       served after the terminal event.
     - sched (dr5_short_period), sys_sched (short period).
   * - DR-6
     - Cap 4, four runs in M1 scan2, then a bist reset. The four tiles restore
       uncounted while four new runs start, so eight arrays test at once. A
       START waiting behind such a restore also survives an ABORT and runs on
       a disabled domain.
     - high
     - A dirty tile sends RESTORING at release and ends with ABORTED (bist
       reset), and the controller counts it in flight. An ABORT cancels a
       waiting START.
     - sched (dr6_restore), top_mission (review), sys_sched (settle and
       restore), obm_tile_msg.
   * - DR-7
     - A decision for array 9 is in the scheduler pipeline when its domain is
       disabled. The ABORT sweep covers only arrays in flight, and START(9)
       goes out a cycle later.
     - medium
     - The issue stage checks every enable again in its own cycle.
     - sched (dr7_disable_in_decision), sys_sched (disable in decision).
   * - DR-8
     - A run aborts after M2 scan1 has compressed two words. The next run's S1
       continues from the stale MISR while S2 starts from the seed, and M1/M2
       mismatches on a fault-free array.
     - high
     - Every START seeds the MISR and clears R, the fail mask and the first
       failing pair. Read data in flight at an abort are discarded.
     - tile_d100_w13 (DR-8), top_mission (review).
   * - DR-9
     - In an event model at cap 4, AGE_LIMIT 31 gives a weight-16 domain 47 %
       of the test time against 70 % among seven weight-1 domains. With seven
       weight-16 domains, one weight-1 domain and AGE_LIMIT 63 the light domain
       gets 6.0 % against 0.9 %.
     - high
     - AGE_LIMIT is 8 bits with a default of 255, and the specification states
       that a small value overrides the weights.
     - sched (dr9_mix_16_and_7x1, dr9_mix_7x16_and_1), sys_fair_mix1,
       sys_fair_mix2.
   * - DR-10
     - A mission master that queues its requests runs at 90 % load. A forced
       slot leaves one access queued until the next idle cycle, and a second
       forced slot before that cycle makes an access wait two cycles (529 times
       in one 4,096-word run).
     - high
     - A forced slot also needs the request to have been low at least once
       since the previous forced slot.
     - wrapper (DR-10), top_mission (review), sys_mission.
   * - DR-11
     - A 40-bit pass wraps after 1.5 million in-flight cycles of a weight-1
       domain, while a 16,384-word run takes 2.4 million cycles at 90 % load.
       The wrapped pass then wins every decision.
     - medium
     - Passes are 48 bits, clamped to the reference plus 2^40, with a common
       offset of 2^46 subtracted when the reference reaches 2^47.
     - sched (dr11_long_run, pass_offset).
   * - DR-12
     - A two-stage eight-way minimum needs about 2.65 ns, and pass plus
       stride times n in one stage about 2.5 ns, against a 2.604 ns clock.
     - medium
     - The minimum takes three stages, and the charge is a register loaded
       ahead of the pass adder.
     - make synth timing report. Its one full run missed 2.604 ns in the RAM
       mapping's bank select (see the README known issues), not in these stages.
   * - DR-13
     - The per-tile flop budget of 3W + 70 leaves out the registered compare
       and most control state. The real figure is nearer 4W + 135, or 711 at
       W = 144.
     - low
     - The budget was restated.
     - make synth cell and flop counts: 201 flops at W = 8 and 771 at
       W = 144, above the restated budget (README known issues).
   * - DR-14
     - A forced slot at cycle t, a one-cycle mission reset at t+1 and a new run
       forced at about t+20 give two forced slots within 32 cycles.
     - low
     - A mission reset loads the spacing counter as if a slot had just been
       forced.
     - tile_d100_w13 (DR-14), wrapper (DR-14), top_mission (review), spacing
       assertion in the wrapper checker.
   * - DR-15
     - A restore on a port that is busy in every cycle never gets a slot, so
       its array stays in flight for ever and holds a cap slot.
     - high
     - After STALL_LIMIT cycles without a grant the tile sends PARKED, stops
       issuing and leaves the in-flight period with its map dirty. The
       scheduler makes the array due again, the results unit marks it
       starved, and a later START resumes the restore and then runs.
     - tile_d100_w13 (DR-4), top_mission (review), parked state of
       obm_tile_msg.
   * - DR-16
     - A run that detected a fault and was then aborted reports nothing, so the
       fault is lost when aborts are frequent.
     - medium
     - ABORTED carries the fail mask and first pair of the compares completed
       before the abort. The results unit counts a nonzero mask as a fail and
       logs it.
     - top_mission (abort_steps), top_detect.
   * - DR-17
     - After a bist reset, restoring arrays and new runs could exceed the cap,
       and a START issued before a RESTORING arrives would be counted twice.
     - high
     - Restoring arrays are in flight and take cap slots, without exclusion.
       The scheduler issues no START during the settle window after bist
       reset release (interface specification, Settle window).
     - sched (dr6_restore), sys_sched (settle and restore), SETTLE_WINDOW
       variant of obm_tile_msg.
   * - DR-18
     - A domain that stays idle for a long time keeps a low pass and then wins
       every decision until it catches up, starving the others.
     - medium
     - A domain that becomes eligible with no array in flight has its pass
       raised to the lowest pass among the other domains that are eligible or
       have an array in flight.
     - sched (idle_domain_return), sys_sched (idle return).
   * - DR-19
     - The due bit of an array can be lost or set twice around a START, an
       expiry and an abort, so an array is either never retried or retried
       after a soft disable.
     - medium
     - START clears the due bit. An expiry or a software request sets it, even
       in flight, and wins over a START in the same cycle. ABORTED for a mission
       write or a stall and PARKED set it again. ABORTED for a soft disable
       does not.
     - sched (due_rule, dr5_short_period), sys_sched (starve and due).

Findings of the protocol models
-------------------------------

The two Murphi models in ``model/`` were written from the architecture before
the RTL. Each finding below is a counterexample that a model produced, and
``make -C model counterexamples`` reproduces it by turning the fix off.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - A run aborts in M1 scan1, before it has changed anything, and the
       sequencer signals reorganization for one cycle with a clean map. A
       mission write to word 0 in that cycle is taken as an edge write. It
       stores the data unchanged and steps the map, so word 0 then reads
       complemented.
     - high
     - An edge write needs a dirty map as well as the reorganization signal.
     - obm_wrapper_pipe (EDGE_NEEDS_DIRTY), wrapper (DR-20), tile_d100_w13
       and tile_d64_w8 (DR-20).
   * - DR-21
     - A restore fetch for edge word e waits behind the mission. A mission
       write to e makes the step, and the held fetch of e is granted in the
       next cycle. Its write-back is then off the edge and refused, and the
       restore stops.
     - high
     - A waiting restore fetch takes its address from the current edge in
       every cycle until it is granted.
     - obm_wrapper_pipe (FETCH_FOLLOWS_EDGE), tile_d100_w13 and tile_d64_w8
       (DR-21).
   * - DR-22
     - After a bist reset a tile sends RESTORING and, after a mission reset,
       ABORTED. A START issued before the RESTORING arrives meets the old
       ABORTED, which the controller takes as the terminal event of the new
       run. The run's own DONE then arrives for an array not in flight.
     - high
     - No START may be issued until every RESTORING has reached the
       controller (the settle window).
     - obm_tile_msg (SETTLE_WINDOW), sched (dr6_restore), tile_d100_w13 and
       tile_d64_w8 (DR-22), sys_sched (settle window).

Repair block
------------

The architecture of the repair block was reviewed in the same way before its
RTL was written. The tests named below are make targets of the repair block
(``make test-<name>``), and every one of them passes in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RDR-1
     - A cold boot with blank fuses loads every segment, so each is loaded
       and empty. An analysis gives memory A spare row 0, a program fuses it,
       and the block is reset. The boot keeps A's loaded but empty segment
       rather than the fuse image, A stays unrepaired, and each retry burns
       another fuse word.
     - high
     - Programming takes only spares that are in the memory, so a loaded
       segment holds every fused spare. The boot merges spare by spare: an
       enabled spare of a loaded segment is kept, and any other spare takes
       its fuse record.
     - repair_e2e_rdr1, repair_e2e_flow, repair_program.
   * - RDR-2
     - At a cold boot every segment is empty and the chain is stuck at 0
       after segment k, or its segments are still in reset, or it is longer
       or shorter than L. Both passes read zeros, the compare passes, the
       update writes empty repairs and no chain error is raised.
     - high
     - Each pass shifts an 8-bit marker of both polarities and must see it
       back at bits L+1 to L+8. First-pass data is used only after its marker
       has checked. The segments leave reset before the block.
     - repair_chain (broken, stuck-at-0, stuck-at-1, one bit longer, one bit
       shorter, segments held in reset).
   * - RDR-3
     - Memory A has one spare row and two spare IOs, and row 5 fails in three
       bits. Analysis 1 takes spare row 0, whose load is pending. Analysis 2
       runs before a chain load, takes spare row 0 as a failing spare, finds
       no row left and reports A unrepairable.
     - high
     - The table keeps an in-memory flag per spare. A spare in the memory
       does not cover its row or IO, and a pending spare is pre-allocated in
       every sub-analyzer and covers.
     - repair_e2e_rdr3, repair_ana_exact (pending and in-memory spares
       preloaded).
   * - RDR-4
     - A fuse word passes its blank check but no bit blows, and the record
       goes to the next word. At boot the all-zero word ends the list and
       every later record is lost, and the next program fails its blank check
       for ever. Three unblown bits of a SEC-DED word can also decode as some
       other memory's record.
     - high
     - Two commit bits are blown only after the word reads back correct. The
       loader reads every word and skips blank, uncommitted and uncorrectable
       ones. Records are appended after the highest non-blank word.
     - repair_verify, repair_abort (blank words below the last record),
       repair_image.
   * - RDR-5
     - With one slot, END(A) and then BEGIN(B) in the next cycle: the BEGIN's
       slot lookup runs before END frees the slot, BEGIN(B) is refused and
       every record of B is dropped. END(A) then BEGIN(A): the BEGIN's table
       read passes END's write, and the second analysis reuses spare row 0.
     - medium
     - END frees its slot tag on lookup into a closing state. A BEGIN that
       needs that slot or names that memory waits until END's table write
       has been issued.
     - repair_ana_stream1, repair_ana_stream, repair_e2e_stream_slot1,
       repair_e2e_stream.
   * - RDR-6
     - A BIST engine is reset after BEGIN and never sends END. Its slot stays
       open, and every chain load and program is refused until a block reset.
     - low
     - The CLEAR command frees every open slot without a result.
     - repair_ana_stream (CLEAR with open slots), repair_commands.
   * - RDR-7
     - A reset during a program pulse drops the supply in the same cycle as
       the strobe, which breaks the supply hold time that the fuse model
       checks.
     - low
     - The specification states a reset as an aborted pulse whose bit may or
       may not blow. The word stays uncommitted and is never loaded.
     - repair_abort, repair_e2e_abort.

Logic BIST block
----------------

The plan of the logic BIST block was reviewed in the same way before its RTL
was written. The tests named below are make targets of the block
(``make test-<name>``), and every one of them passes in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LDR-1
     - In a deterministic session the final unload steps the ring, and every
       step wants channel bits, but no record follows the last pattern. The
       unload waits until the stream timeout, the last checkpoint is never
       compared, and with no timeout the session hangs.
     - high
     - The final unload shifts zeros in and the ring does not step, in both
       modes. The cycle formula and the reference model follow.
     - lbist_ldr1 (the source stops at the last word of the last record),
       lbist_det_pass.
   * - LDR-2
     - Records k and k+1 both carry masks. Mask k waits in a single staged
       register until the unload of k, mask k+1 waits at the head of an
       in-order FIFO, and the init data of pattern k+1 is behind it, so
       nothing moves. Even at the earliest safe move each load stalls by
       about 12 cycles at 512 chains, and the stated source rate left out
       header and mask words.
     - high
     - Words are parsed on arrival. Mask words go to a two-entry queue behind
       the active register and data words to a FIFO of M + 4 words. The move
       to the active register follows the delayed MISR enable. The source
       rate is one record of 1 + M + D words per pattern period.
     - lbist_ldr2 (64 chains), lbist_c512_mask (512 chains), lbist_t_rate
       and lbist_t_rate512 (no step waits, pattern period against the
       formula).
   * - LDR-3
     - Scan enable reaches the far flops three cycles late. At the end, or
       after an abort in mid-load, the reset phase clocks the core in the
       next cycle, so far flops shift instead of resetting and the core is
       given back holding test data. At the start, scan enable rises with
       the first shift, so the first load takes mission-dependent values at
       SHIFT_DIV 1 and the first signature fails at random.
     - high
     - Scan enable rises in SETTLE, and SETTLE must be at least DEAD_POST.
       An end or an abort lowers scan enable and waits DEAD_PRE cycles
       before the reset phase. Test mode falls while the core's reset is
       held, and the reset is released after SETTLE.
     - lbist_ldr3 (scan-enable delay in the core model, an abort in every
       phase, the core's reset state checked at every session end), the
       mission-safety proofs of ``make formal``.
   * - LDR-4
     - CAPTURE 2 with an unknown source in masked chain 3 that feeds a flop
       of unmasked chain 7. Pulse 1 captures a random value, pulse 2 carries
       it into chain 7, and the signature changes from session to session.
     - high
     - The mask rule covers every chain that holds an unknown source or a
       flop that one reaches within CAPTURE - 1 pulses. The reference model
       computes that set from the core model.
     - lbist_ldr4, lbist_t_clean1 and lbist_t_clean2 (100 fault-free
       sessions each), lbist_t_unmasked.
   * - LDR-5
     - ACK_TIMEOUT expires, the request is withdrawn, and the system raises
       the acknowledge late. A new start finds the acknowledge already high
       and shifts the core, while the system has meanwhile returned the core
       to service.
     - high
     - A four-phase handshake: the request rises only after a cycle with the
       acknowledge low, and a session ends only after the acknowledge has
       fallen.
     - lbist_ldr5 (a late acknowledge after a timeout, followed at once by a
       new start), the handshake proof of ``make formal``.
