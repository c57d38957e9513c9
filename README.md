# Osier-MBIST

Osier-MBIST is a transparent in-field memory BIST block. It tests up to 128
embedded single-port SRAM arrays (64 to 16,384 words, 8 to 144 bits) while the
mission keeps using them. Each array runs TRSMarch on the idle cycles of its own
mission port, keeps every word readable through a polarity map while part of it
is complemented, and is restored word by word when a run is interrupted. A
central controller shares test time across eight safety domains by weighted
stride scheduling and reports results through APB4 registers and one interrupt
per domain. The method follows the TRSMarch paper on parallel transparent BIST
of multiple embedded memory arrays (IEEE Transactions on Computer-Aided Design,
2002), without its bit-serial scan chain and without its global MISR.

Next to it sits its first companion, a built-in repair analyzer with a fuse
loader. It finds a repair for each failing memory from the fail records of a
memory BIST engine, keeps the chip's repairs in a one-time programmable fuse
array, and loads them into the memories' spare rows and spare IOs at every
power-up. It has no RTL connection to the transparent BIST block and can be
used alone, with any engine that sends its fail stream.

The second companion is a logic BIST controller with scan compression. It
takes one processor core from the system between its mission tasks, loads the
core's scan chains from a ring generator through a phase shifter, gives
capture pulses at speed, compacts the responses into a MISR, compares a
signature at every checkpoint and hands the core back after a reset. Its
patterns are pseudo-random from a seed, or deterministic top-up patterns that
arrive compressed on a 32-bit stream. It too is usable alone.

This revision is release 1.3.1. The layout of its repair block meets every
sign-off figure, hold at the fast corner included (`make pnr-repair`). The
transparent BIST and logic BIST blocks have the RTL of release 1.3.

```
            APB4 ──► obm_apb_regs ──► obm_scheduler ──► START / ABORT / CONFIG
 irq_o[7:0] ◄────── obm_results ◄────────────────────── events
                                      │ ▲
                              obm_net (registered tree, radix 4)
                                      │ ▲
               ┌──────────────────────┴─┴─────────── one leaf per tile
   tile k:  obm_march_seq ──test port──► obm_wrapper ──► obm_sram_1rw
               │   ▲ tagged raw read data   ▲   │
               ▼   │                        │   └──► mission read data
            obm_signature        mission port (req, we, addr, wdata, ready)
```

The repair block:

```
 fail stream ──► obm_repair_analyzer ──┐                  ┌──► fuse macro
 (BEGIN/FAIL/END)  slots, sub-analyzers │                  │
                                        ▼                  │
        APB4 ──► obm_repair_apb ◄──► obm_repair_table ◄──► obm_fuse_ctrl
  irq_o ◄───────┘  commands         (one-port RAM)    ▲   (read, program, SEC-DED)
                                        ▲             │
                                obm_repair_loader ────┘  (boot, chain load, program walk)
                                        │
                                obm_repair_chain ──► segment 0 ──► … ──► segment N-1 ──┐
                                        ▲                                              │
                                        └────────────── chain return ◄─────────────────┘
          obm_repair_segment: one beside each memory, drives its spare row and spare IO pins
```

## Features

- Mission pass-through on raw stored bits with no added read latency. Ready
  comes from registered state, and a mission access waits at most one cycle.
- Polarity map per array (boundary and two polarities, canonical form), so a
  mission read returns the true word in any state of a run or a restore.
- Base TRSMarch (10n reads, 4n writes) and the read-sensitive extension (14n
  reads, 4n writes), any depth from 64 to 16,384, with a word-wide MISR per
  array and eight compare points.
- Abort on a mission write, a soft disable, a stall watchdog or a mission reset,
  followed by reorganization in the march order. A restore on a busy port parks
  and frees its concurrency slot.
- Forced test slots (at most one in 32 cycles), a pipelined command and event
  tree, weighted fair scheduling with aging and a cap of 1 to 16 concurrent
  arrays, per-domain period timers, starvation status, a fail log and per-domain
  counters and interrupts. The weights hold for a domain of one array as for a
  domain of forty, and a domain to which a build maps no array costs no
  scheduling logic.
- Build options EXTENDED_EN, FORCED_SLOT_EN and FAIL_LOG_EN remove their logic.

The repair block:

- A fail stream of BEGIN, FAIL and END records taken at one record per cycle,
  up to 16 analysis slots, and six sub-analyzers per slot, one for each order
  of two spare rows and two spare IOs. The analysis is exact: it finds a repair
  whenever one exists with the free spares, and one with the fewest spares.
- Spares already in the memory and spares whose load is still pending are told
  apart, so two analyses before one chain load give one repair, and a spare
  that itself fails is replaced by the next.
- A repair table in one RAM, 128 memories of 64 to 16,384 words and 8 to 144
  bits with up to two spare rows and two spare IOs each.
- A fuse controller with programmable read, pulse, setup, hold and gap times,
  blank check, read-back verify and bit retry, SEC-DED records and two commit
  bits blown last, so that a half-programmed word is never loaded.
- A serial repair chain with an 8-bit marker in both passes, which finds a
  broken, stuck or wrongly sized chain even at a cold boot, one shift every
  CHAIN_DIV cycles (1 to 16), and segments that keep their repair through a
  reset of the block.
- An automatic boot that merges the chain and the fuses spare by spare, a
  soft repair by chain load, and a programming walk behind an unlock key and
  the chip's `pgm_allow_i`.

The repair block's specification is
[doc/repair_interface.rst](doc/repair_interface.rst) and its microarchitecture
[doc/repair_design.rst](doc/repair_design.rst). Software uses
[sw/obm_repair_regs.h](sw/obm_repair_regs.h).

The logic BIST block:

```
   APB4 ──► obm_lbist_apb ──► obm_lbist_session ──► cut_req_o / cut_ack_i
  irq_o ◄──┘ (config, sigs)        │  start, abort, result, compare
  start_i, abort_i ────────────────┤
  done_o, pass_o ◄─────────────────┤
                                   ▼
  pattern stream ──► obm_lbist_stream ──► obm_lbist_seq ──► scan_en_o, cut_clk_en_o,
  (valid/ready)     (header, mask queue,  (shift, dead,       test_mode_o, cut_rst_no
                     FIFO, unpacking)      capture, reset)
                        │ channel bits        │ step strobes
                        ▼                     ▼
                   obm_lbist_decomp ──► chain_si_o[NUM_CHAINS-1:0] ──► core under test
                   (ring, injectors,                                        │
                    phase shifter)                                          │
                   obm_lbist_compact ◄── chain_so_i[NUM_CHAINS-1:0] ◄───────┘
                   (mask, XOR groups, MISR) ──► signature to obm_lbist_session
```

Its features:

- 1 to 512 scan chains of unequal lengths up to 4,096 flops, one shift every
  SHIFT_DIV cycles (1 to 16), 1 to 4 capture pulses at speed, and DEAD_PRE and
  DEAD_POST cycles with the core's clock stopped around every change of scan
  enable, at the session's edges too.
- A ring generator and a MISR of 32, 64, 96 or 128 bits on primitive
  pentanomials, three ring taps per chain from a generated table whose
  generator checks that no two chains see the same sequence within 4,096
  steps, and an XOR space compactor for more chains than MISR inputs.
- Checkpoints every INTERVAL patterns and after the final unload, each against
  its own expected signature (up to 16), with the first failing checkpoint,
  its signature and the failing count kept, and STOP_ON_FAIL.
- Deterministic mode: records of a header, an optional per-pattern chain mask
  and packed channel bits, parsed on arrival into a two-entry mask queue and a
  data FIFO, so a source at one record per pattern period never stalls a load.
  A slow source lengthens the pattern and loses nothing, and a stalled stream
  ends the session after STREAM_TIMEOUT cycles.
- A four-phase request and acknowledge with the system, an acknowledge
  time-out, abort by pin or register in any phase, acknowledge loss, and a
  reset phase that hands the core back in its reset state.
- Reset values of every configuration register from parameters, so that
  `start_i` alone runs a power-on self test.
- DET_EN = 0 removes the stream unit.

### Using the logic BIST block

You build `obm_lbist_top` from rtl/obm_lbist.f, with rtl/obm_lbist_chk.f for
the bound checkers. No file of the other two blocks is needed. You connect the
core's chain inputs and outputs to `chain_si_o` and `chain_so_i`, its clock
gate enable to `cut_clk_en_o`, its scan enable tree to `scan_en_o`, its test
points to `test_mode_o` and its reset to `cut_rst_no`, and the system's
request and acknowledge to `cut_req_o` and `cut_ack_i`. Set SHIFT_LEN to the
longest chain, DEAD_PRE and DEAD_POST to at least the scan-enable delay, and
the static mask by the specification's rule for unknown sources. For a
power-on self test you give DEFAULT_SIGS and DEFAULT_MASK the signatures and
mask of your core and tie `start_i` to the system's test request.

The specification is [doc/lbist_interface.rst](doc/lbist_interface.rst) and
the microarchitecture [doc/lbist_design.rst](doc/lbist_design.rst). Software
uses [sw/obm_lbist_regs.h](sw/obm_lbist_regs.h).

### Using the repair block

You build `obm_repair_top` from rtl/obm_repair.f and a RAM list
(rtl/obm_ram_generic.f in simulation, syn/asap7/obm_sram_1rw.sv on ASAP7),
with rtl/obm_repair_chk.f for the bound checkers. No file of the transparent
BIST block is needed. You describe each memory in the `GEOM` parameter and
place one `obm_repair_segment` beside each memory, on the chain from
`chain_so_o` back to `chain_si_i`, with the memory's own power-on reset. Hold
the memories in reset until `repair_ready_o` rises.

Next to the transparent BIST block the two share the clock and nothing else.
That block tests in the field and keeps its own results. The repair block
takes the fail records of a manufacturing or power-on BIST engine, which must
take the memories offline while it writes its own backgrounds, and its repairs
then hold for every later transparent run.

The specification is [doc/interface.rst](doc/interface.rst), the
microarchitecture is [doc/design.rst](doc/design.rst) and the design review
table is [doc/design_review.rst](doc/design_review.rst). Software uses
[sw/obm_regs.h](sw/obm_regs.h).

## Build and test

You need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and eqy
with Yices, GNU make 4.4, gcc and Python 3 (ccache is used when installed). The
continuous integration (.ci/run) runs exactly this command:

    make -j$(nproc) -k ci

It runs these targets, which you can also run alone:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `obm_top`, default build and each build option at 0 (waivers in rtl/lint.vlt, each with its reason), on `obm_repair_top` at its defaults and at 1 and 128 memories (waivers in rtl/obm_repair_lint.vlt), and on `obm_lbist_top` at its defaults, at 1 and 512 chains and at DET_EN = 0 (waivers in rtl/obm_lbist_lint.vlt) |
| `make test` | every self-checking unit and top-level test of the three blocks, fixed seeds, random initial state, assertions on, from 1 to 128 arrays or memories and 1 to 512 chains |
| `make test-<name>` | one test, for example `make test-wrapper` |
| `make elab` | Yosys reads each block on every build option and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | SymbiYosys proofs of the wrapper invariants at 8 words of 4 bits, of the repair block's SEC-DED code over every data word, of its segment (the active stage changes only on update) at five geometries, and of the logic BIST block's mission safety on its session and sequencer |
| `make coverage` | merges the line, branch and cover-point data that the test runs wrote, against the exclusions in dv/coverage/exclusions.txt, and fails on a test-plan or checker cover point that is never reached, once for each block |
| `make mutants` | applies each one-line mutant of dv/mutants/mutants.tsv (deliberate test bugs) to a copy of the tree and runs the test that must catch it, or proves it equivalent with its Yosys script in dv/mutants/equiv |

Every test binary is built once. The builds that reach RTL lines count
coverage, so `make coverage` only merges what `make test` left behind. The
128-array builds, the main system build and the fault detection build are left
uncovered, because the counters slow their long runs two to three times and
the merged figures are the same without them. The fairness runs of 18 arrays
share the main system binary. Builds whose runs take seconds compile their C++
at -O0, the others compile their per-cycle code at -O1. The testbenches'
initial-block code is compiled at -O0 in every build
(dv/common/obm_vl_initial.mk), because Verilator puts each
testbench's tasks into one coroutine of up to 100,000 lines, which GCC takes
many times longer to compile at -O1 than at -O0. The runs of the main system
binary are somewhat slower for it, which costs far less than the compile time
it saves. A build that no mutant uses compiles its model as one C++ file at
-O0, or as two (the per-cycle code at -O1 and the rest at -O0), because each
generated file compiled on its own repeats the compile of Verilator's runtime
headers, which took half the CPU of a build. The builds that mutants use keep
Verilator's own split into many C++ files, so that a mutant's build takes every
file it leaves unchanged from the compiler cache. The repair testbench keeps its
tasks out of line, as the logic BIST testbench does, because Verilator
otherwise copies every task into one coroutine at each call. The tests of the
128-array binary run under a make of their own, with job slots of its own,
which starts its runs as soon as the binary is built, and every other job runs
at a lower priority. A mutant's test
stops at its first error (`+stop_on_error`), and a mutant build compiles at the
level of its test's build. The two 2,000,000-cycle fairness
runs at 128 arrays take about 20 minutes each, so they run in `make regress`
rather than in `make test`, and a 400,000-cycle run at cap 4 on the same binary
(`make test-sys128_fair_short`) stays in `make test`.

Outside the continuous integration (FLOW_HOME must point at the OpenROAD flow):

| target | what it does |
|---|---|
| `make regress` | the two 2,000,000-cycle fairness runs at 128 arrays, cap 4 and cap 16 |
| `make model` | the two Murphi models of the wrapper protocol (Debian package rumur) |
| `make synth` | ASAP7 synthesis of a 128-array configuration, its timing report by path group, and cells and flops per tile |
| `make pnr` | the stock OpenROAD flow on the reduced 4-array configuration, its timing at both corners, and the sign-off table of syn/report_pnr.py, which fails on a missing report, section or figure and on any figure off target |
| `make pnr-report` | the sign-off table of the layout already built, without running the flow |
| `make gl-test` | one top-level test (base run, abort by a mission write with its restore, mission reads throughout) on the RTL of the reduced build and then on its netlist |
| `make gl-reset` | the netlist of the reduced build started from X in Icarus, both resets held, every control output known after release, and a mission write and read in the first cycles |
| `make gl-synth` | synthesis of the reduced build alone, for the gate-level targets |
| `make synth-repair` | ASAP7 synthesis of the repair block at 128 memories of mixed geometry, 8 slots and 256 fuse words, its timing by path group, and cells and flops per unit |
| `make pnr-repair` | the stock OpenROAD flow on the same repair configuration with 2 analysis slots, which keeps it under 40,000 cells, its timing at both corners and the sign-off table |
| `make pnr-repair-report` | the sign-off table of the repair layout already built |
| `make gl-test-repair` | one top-level test of the repair block (cold boot from a fuse image, analysis, chain loads, retests, program, cold boot) on the RTL of its layout build and then on its netlist |
| `make gl-reset-repair` | the repair layout netlist started from X in Icarus, both resets held, every control output known after release, `repair_ready_o` low until the boot ends, and an APB read in the first cycle after reset |
| `make synth-lbist` | ASAP7 synthesis of the logic BIST block at 256 chains, RING_W and MISR_W 64, 8 channel inputs and 8 signatures, its timing by path group, and cells and flops per unit |
| `make pnr-lbist` | the stock OpenROAD flow on the same logic BIST configuration, its timing at both corners and the sign-off table |
| `make pnr-lbist-report` | the sign-off table of the logic BIST layout already built |
| `make gl-test-lbist` | one top-level test of the logic BIST block (pseudo-random sessions that pass and fail on a stuck-at fault with and without STOP_ON_FAIL, deterministic sessions with masks, stalls, a wrong header and an abort) on the RTL of its layout build and then on its netlist |
| `make gl-reset-lbist` | the logic BIST layout netlist started from X in Icarus, every control output known after release, every core-side output at its mission value in and after reset, the reset value of every register, an APB read in the first cycle and a short session |

The gate-level targets take the routed netlist of `make pnr` (or `make
pnr-repair`, `make pnr-lbist`) when there is one and the synthesized netlist otherwise, and print
which. `NETLIST=<file>` chooses another.

File lists: rtl/obm.f is the design, rtl/obm_chk.f the bound checkers,
rtl/obm_repair.f and rtl/obm_repair_chk.f the same for the repair block,
rtl/obm_lbist.f and rtl/obm_lbist_chk.f for the logic BIST block,
rtl/obm_ram_generic.f the generic RAM model and syn/obm_ram_asap7.f the ASAP7
RAM mapping with the project's own simulation models of the fakeram7 macros.

## Measured results

Each figure below was printed by the make target in its row, on fixed seeds.
The layout, gate-level and `make synth` figures were measured on the RTL before
three functions of obm_apb_regs.sv and obm_march_seq.sv were rewritten with a
single exit, so that line coverage counts their arms. Eqy proved both modules
equivalent to their earlier versions: the register file at its default
parameters, at FAIL_LOG_EN = 0 and at EXTENDED_EN = FORCED_SLOT_EN = 0, and
the sequencer at depths 64, 100 and 4,096 and without the extension.

| figure | target | measured | make target |
|---|---|---|---|
| longest mission wait, random traffic suite (queuing and non-queuing masters) | at most 1 cycle | 1 cycle | `make test-sys_mission` |
| longest mission wait, queuing master at 90 % load with forced slots (DR-10) | at most 1 cycle | 1 cycle | `make test-top_mission` |
| base run, 4,096 words, 90 % uniform random mission reads | at most 650,000 cycles | 569,296 cycles | `make test-sys_progress` |
| extended run, same conditions | at most 850,000 cycles | 734,740 cycles | `make test-sys_progress` |
| domain shares, 18 arrays, weights 1 to 8, cap 4, saturated, 2,000,000 cycles | within 5 points of 2.78 to 22.22 % | 2.78, 5.56, 8.33, 11.12, 13.89, 16.66, 19.45, 22.21 % | `make test-sys_fair_w8` |
| domain shares, one weight-16 and seven weight-1 domains | 69.57 % and 4.35 %, within 5 points | 69.48 % and 4.34 to 4.39 % | `make test-sys_fair_mix1` |
| domain shares, seven weight-16 and one weight-1 domain, 256-word arrays | 14.16 % and 0.88 %, within 5 points | 14.15 to 14.16 % and 0.93 % | `make test-sys_fair_mix2` |
| domain shares, 128 arrays, weights 8, 1, 7, 5, 6, 4, 3, 2, cap 4, saturated, 2,000,000 cycles | within 5 points of 22.22, 2.78, 19.44, 13.89, 16.67, 11.11, 8.33, 5.56 % | 22.20, 2.78, 19.46, 13.88, 16.67, 11.12, 8.33, 5.56 % (model within 0.03 points), measured in release 1.1 and not rerun on this revision | `make test-sys128_fair_cap4` (in `make regress`) |
| same at cap 16 | same | 22.21, 2.78, 19.44, 13.91, 16.67, 11.11, 8.33, 5.56 % (model within 0.03 points), measured in release 1.1 and not rerun on this revision | `make test-sys128_fair_cap16` (in `make regress`) |
| same at cap 4 over 400,000 cycles | same | 21.98, 2.78, 19.28, 14.13, 16.74, 11.17, 8.39, 5.53 % | `make test-sys128_fair_short` |
| most arrays in flight, counted from START to the terminal event at the tree root | the cap | 4 at cap 4, 16 at cap 16, 1 at cap 1 | `make test-sys128_fair_short`, `make test-sys128_fair_cap16`, `make test-sys128` |
| domain shares, one array per domain, weights 16 and 1 at cap 1, three mixes at cap 2 and 3, domains 2 and 6 without arrays | within 5 points of the scheduler model | 92.16 % and 7.84 % against 92.28 % and 7.72 % at cap 1, every share within 0.3 points | `make test-top_domain_weights`, `make test-top_domain_sched` |
| bist reset with 16 dirty maps at cap 16, 128 arrays | 16 RESTORING, each ends ABORTED (bist reset), at most 16 in flight, no START in the settle window (288 cycles) | as specified, first START 455 cycles after release | `make test-sys128_restore` |
| terminal events per START at the tree root, 128 arrays, disables with every slot full | exactly one | exactly one (162 STARTs over eight rounds), every map clean, every word holds its last mission-written value | `make test-sys128_disable` |
| single SAF, TF and different-word CFst and CFid detected | at least 99 % of 5,000 | 100.00 % (5,000 of 5,000) | `make test-top_detect` |
| false fails over fault-free runs | 0 | 0 of 128 runs | `make test-top_detect` |
| same-word CFst detected after ten runs with fresh backgrounds | at least 90 % | 95.6 % (153 of 160), theory 1-(3/4)^10 = 94.4 % | `make test-top_detect` |
| read faults detected in extended runs (40 of each) | reported | RDF, DRDF, IRF, RRF, CFrd, CFir, CFds 100 %, CFrr 82.5 % | `make test-top_detect` |
| reads and writes per run at n = 64, 100, 128 and 4,096 | 10n and 4n base, 14n and 4n extended | exact | `make test-top_mission`, `make test-tile_d4096_w144` |
| wrapper invariants at 8 words of 4 bits | proved | proved by k-induction and PDR | `make formal` |
| one-line RTL mutants of dv/mutants/mutants.tsv | 30, at most two waived | 27 caught, 2 proved equivalent with Yosys (M16, M18), 1 waived (M10), 0 survived | `make mutants` |
| RTL line and branch coverage over the tests, the test plan's cover points and the checkers' cover points | 90 %, every cover point hit | 99.8 % lines (1,043 of 1,045), 99.7 % branches (384 of 385), 41 of 41 cover points, 9 of 9 checker cover points | `make coverage` |
| `make ci` wall time on a clean clone, three blocks | within 30 minutes on 8 cores, within 90 minutes on 2 cores | missed on 2 cores: after 90 minutes with `taskset -c 0,1` and an empty HOME the run had finished the 21 proofs and 57 of the 61 mutants but started only 132 of its 158 test runs (release 1.3, see known issues); on 8 cores the landing run of release 1.3 took 20 min 15 s, and this revision's run passed in 61 min 26 s while a layout and a gate-level run shared its cores, which gives no figure for the limit | `.ci/run` (`make -j$(nproc) -k ci`) |
| worst setup slack, 128 arrays, slow corner, before placement | 0 ps or more at 2.604 ns | +410.6 ps in to register (a mission address to the write data of a 2048x39 fakeram7 macro), +1,326.3 ps register to register, +739.7 ps register to output | `make synth` |
| worst hold slack, 128 arrays, fast corner, before placement | 0 ps or more | -1.5 ps register to macro write data (see known issues), +85.6 ps in to register, +25.2 ps register to output | `make synth` |
| cells, flops and macros, 128 arrays | reported | 731,190 cells, 123,471 flops, 669 fakeram7 macros | `make synth` |
| flops per tile, without RAM storage | about 4W + 135 | 200 at W = 8 (budget 167), 769 at W = 144 (budget 711), every tile over | `make synth` |
| cells of the reduced 4-array build | 40,000 or fewer for one layout run | 37,481 cells, 6,302 flops | `make pnr` (synthesis step) |
| controller of the reduced build, kept per unit | reported | 25,255 cells (scheduler 12,204, fail log 4,854, APB registers 4,828, results 3,367), measured on the revision before the blank cycles after a terminal event | `make -C syn synth-units` |
| routed reduced build, 4 arrays | every net routed, no router DRC violation | 0 of 38,065 nets unrouted, 0 DRC and 0 antenna violations, 39,969 standard cells and 2 macros on 6,268 um^2 (37 % utilization) | `make pnr` |
| worst setup slack, routed reduced build, slow corner | 0 ps or more at 2.604 ns | +336.4 ps (in to out), +628.4 ps in to register, +1,452.1 ps register to register, +738.0 ps register to output, TNS 0 | `make pnr` |
| worst hold slack, routed reduced build, fast corner | 0 ps or more | +15.2 ps (register to register), +51.4 ps in to register, +149.6 ps register to output, +175.1 ps in to out, TNS 0 | `make pnr` |
| gate-level reset from X in Icarus, synthesized and routed reduced build | every control output known, first-cycle write read back | pass on both, 2,026 checks each | `make gl-reset` |
| gate-level top-level test, reduced build | pass, checked as in RTL | pass on the RTL, the synthesized netlist and the routed netlist, 20,039 checks each | `make gl-test` |

The repair block's figures, each printed by the make target in its row on
fixed seeds:

| figure | target | measured | make target |
|---|---|---|---|
| analyzer against an exhaustive search of the free spare rows and IOs, random fault maps near the edge of repairability on 128 drawn geometries (0 to 2 spares of each kind, some in the memory, some pending) | at least 20,000 maps, agreement on every map, every repair covers every fail with the fewest spares | 20,000 maps, 1,118,274 records, 0 disagreements: rows 1,394 repairable and 2,232 not, IOs 1,101 and 2,033, clusters 1,706 and 1,928, scattered 2,111 and 1,913, mixed 1,001 and 2,200, faulty spares 1,141 and 636, fault-free 604 | `make test-repair_ana_exact` |
| same on one slot, 10 memories | agreement on every map | 3,000 maps, 0 disagreements | `make test-repair_ana_exact1` |
| reference analyzer against the search, no RTL | agreement | 10,000 maps, 0 disagreements | `make test-repair_ana_model` |
| FAIL records taken per cycle, back to back, at the top level | 1 per cycle | 1.0000 (1,000 records in 1,000 cycles), also at one slot | `make test-repair_e2e_rate`, `make test-repair_e2e_rate_slot1` |
| stall cycles of BEGIN and END back to back, and of dropped records | at most one per BEGIN or END, none for a dropped record | 0 | `make test-repair_ana_stream`, `make test-repair_e2e_stream` |
| boot, reset release to `repair_ready_o`, 128 memories of the longest segment (49 bits, chain of 6,272 bits), blank fuses, CHAIN_DIV 4, reset fuse timing | fewer than 56,000 cycles | 54,733 cycles | `make test-repair_boot128` |
| chain shifts within a pass | one every CHAIN_DIV cycles, later only as the specification allows | 1 cycle apart at CHAIN_DIV 1, 2 apart at CHAIN_DIV 2, 4 apart at CHAIN_DIV 4 with 16 late shifts per boot of one cycle each, all next to a one-bit segment | `make test-repair_div1`, `make test-repair_rate`, `make test-repair_image_rate` |
| boot, 128 memories of mixed geometry from a fuse image with clean, corrected, uncorrectable, uncommitted, invalid and blank words | fewer than 56,000 cycles | 25,821 cycles | `make test-repair_image` |
| end to end, 8 memories: inject faults, analyze, chain load, retest, program, block reset, retest, cold boot, retest | zero fails on every repairable memory | fails per memory before repair 16, 713, 2,314, 6, 15, 0, 7, 22. Two memories whose first spare was faulty are mended by a second analysis and load, and from then on only the memory reported UNREPAIRABLE fails (15), after the program (12 fuse records), the block reset and the cold boot alike | `make test-repair_e2e_flow` |
| window read once STATUS.SLOTS reads 0 after END m, BEGIN m and END m back to back, 6 memories, 2 slots, idle gaps 0 to 2, reads from 0 to 7 cycles after the BEGIN | the last END's result on every try, SLOTS at most NUM_SLOTS | CLEAN on all 24 tries, and SLOTS reads 2 (NUM_SLOTS) while a BEGIN waits behind an open and a closing slot | `make test-repair_slots_ready` |
| same under traffic, 8 slots, 160 rounds of analyses with retests right after their END, polling started at varying offsets | every window word the last END's result | 487 retests (354 BEGINs within three cycles of their END), 0 stale words | `make test-repair_e2e_slots` |
| PROGRAM that meets a fuse word that is not blank, then PROGRAM again | PGM_NOT_BLANK with FUSE_NEXT one past the word, then the record committed there | as specified, and a cold boot skips the word | `make test-repair_pgm_not_blank` |
| SEC-DED decoder over every data word | every single-bit error corrected, every double-bit error flagged | proved, abc pdr and k-induction | `make formal` |
| segment outputs | change only after an update or a reset | proved at five geometries, k-induction and abc pdr | `make formal` |
| one-line RTL mutants of the repair units (M32 to M46 of dv/mutants/mutants.tsv) | about 15, at most one waived | 15: 14 caught, 1 proved equivalent with Yosys (M39), none waived | `make mutants` |
| RTL line and branch coverage of the repair block, its test-plan and checker cover points | 90 %, every cover point hit | 94.7 % lines (1,206 of 1,273), 94.0 % branches (409 of 435), 35 of 35 cover points, 31 of 31 checker cover points | `make coverage` |
| worst setup slack, repair block at 128 memories, 8 slots, 256 fuse words, slow corner, before placement | 0 ps or more at 2.604 ns | +261.4 ps in to register (`psel_i` through the table arbitration to an analyzer register), +1,210.6 ps register to register, +853.8 ps register to output | `make synth-repair` |
| worst hold slack, same, fast corner, before placement | 0 ps or more | +3.6 ps register to macro write data, +118.2 ps in to register, +25.2 ps register to output | `make synth-repair` |
| cells, flops and macros of the repair block, same configuration | reported, analyzer about 2,500 flops | 45,763 cells, 5,184 flops, 6 fakeram7_64x25 macros; analyzer 36,724 cells and 3,918 flops (see known issues), loader 4,522 and 674, register file 2,461 and 356, fuse controller 1,480 and 219, table 524 and 5, chain 52 and 12 | `make synth-repair` |
| routed repair block, 128 memories, 2 slots, 256 fuse words | every net routed, no router DRC violation | 0 of 30,190 nets unrouted, 0 DRC and 0 antenna violations, 31,413 standard cells and 6 macros on 4,188 um^2 (38 % utilization) | `make pnr-repair` |
| worst setup slack, routed repair block, slow corner | 0 ps or more at 2.604 ns | +263.2 ps in to register, +1,230.4 ps register to register, +648.1 ps register to output, +290.0 ps in to out, TNS 0 | `make pnr-repair` |
| worst hold slack, routed repair block, fast corner | 0 ps or more | +20.9 ps register to macro write data of the table RAM, +111.9 ps in to register, +133.3 ps register to output, +187.9 ps in to out, TNS 0 | `make pnr-repair` |
| gate-level reset from X in Icarus, repair layout build | every control output known after release, `repair_ready_o` low until the boot ends, APB read in the first cycle | pass on the synthesized and the routed netlist, 391,100 checks each | `make gl-reset-repair` |
| gate-level top-level test, repair layout build (cold boot from a fuse image, analysis of 12 memories, chain loads, retests, program, cold boot, retest) | pass, checked against the reference model | pass on the RTL, the synthesized netlist and the routed netlist, 26,987 checks each | `make gl-test-repair` |

The same-word CFst rate after r runs (`make test-top_detect`) follows 1-(3/4)^r:

| r | 1 | 2 | 3 | 4 | 5 | 6 | 7 | 8 | 9 | 10 |
|---|---|---|---|---|---|---|---|---|---|---|
| measured % | 28.1 | 45.0 | 58.1 | 72.5 | 80.6 | 86.9 | 92.5 | 93.8 | 94.4 | 95.6 |
| theory % | 25.0 | 43.8 | 57.8 | 68.4 | 76.3 | 82.2 | 86.7 | 90.0 | 92.5 | 94.4 |

`make pnr` takes a reduced configuration of 4 arrays (64x8 and 100x13 in flops,
128x64 and 256x32 on one fakeram7 macro each) in domains 0 to 3 through the
stock OpenROAD flow.

The controller is most of the reduced build, because its size is set by the
eight domains and not by the four arrays. Domains without arrays cost nothing:
their counts, charges and passes are constants, and each in-flight count is as
wide as the largest domain needs. What remains for the four used domains is
their stride multiplies and 48-bit pass adders with the clamp and offset, the
two three-stage eight-way minimums (735 flops between them), the 16-entry fail
log (882 flops) and the per-domain registers and counters. A shallower fail
log (FAIL_LOG_DEPTH 8 or 4) or FAIL_LOG_EN = 0 saves a further 2,300 to 4,800
cells.

The logic BIST block's figures, each printed by the make target in its row on
fixed seeds.

| figure | target | measured | make target |
|---|---|---|---|
| session cycles against the specification's formula, both modes, SHIFT_DIV 1, 2 and 16, CAPTURE 1 to 4, INIT_STEPS 0 and 15, with aborts, STOP_ON_FAIL and acknowledge loss | exact, in CYCLES and at the ports | 55 of 55 sessions exact | `make test-lbist_t_period` |
| steps that wait in deterministic sessions from a source at one record per pattern period, a mask in every record | 0 at 64 and at 512 chains | 0 at 64 chains (period 78 cycles, formula 78), 0 at 512 chains (period 46, formula 46) | `make test-lbist_t_rate`, `make test-lbist_t_rate512` |
| chain loads and signature under random stream stalls of 300, 600 and 900 per mille | every load bit for bit as the model, signature independent of the stalls | as the model in every case, with 0, 7 and 1,480 waiting cycles at 64 chains and 68, 563 and 3,755 at 512 | `make test-lbist_t_rate`, `make test-lbist_t_rate512` |
| random test cubes encoded by the testbench's GF(2) solver, 64 chains of 256 bits, NUM_INPUTS 8, INIT_STEPS 8 | at least 95 % at 2 % care bits, every encoded cube delivered exactly | 100 % at 2 % (40 of 40), 100 % at 1 % (20 of 20) and at 5 % (20 of 20), 0 care bits wrong in the core model | `make test-lbist_t_encode` |
| single stuck-at faults of the core model failing as the reference model predicts | at least 2,000 faults, every predicted fail at its checkpoint and no other | 2,374 faults, 1,906 predicted to fail, all 2,374 as predicted (result, checkpoints, FAIL_SIG, CYCLES, APPLIED) | `make test-lbist_t_detect` |
| fails over fault-free sessions with fresh seeds and the mask rule applied | 0 in 100 at CAPTURE 1 and 0 in 100 at CAPTURE 2 | 0 of 100 (4 chains masked), 0 of 100 (20 chains masked) | `make test-lbist_t_clean1`, `make test-lbist_t_clean2` |
| sessions with one unknown source left unmasked | fail | 3 of 3 fail | `make test-lbist_t_unmasked` |
| stuck-at coverage of the core model | reported, misses listed | 85.9 % (2,041 of 2,374) with 256 pseudo-random patterns, 99.8 % (2,370) with 22 deterministic top-up patterns; misses g64.in1, g83.in1, g241.in0 and g329.in2, each an AND input stuck at 1 | `make test-lbist_t_coverage` |
| one-line RTL mutants of the logic BIST units (M47 to M61 of dv/mutants/mutants.tsv) | about 15, at most one waived | 15: 13 caught, 1 proved equivalent with Yosys (M50), 1 waived (M55), on the final RTL | `make mutants` |
| worst setup slack at 256 chains, RING_W and MISR_W 64, 8 channel inputs, 8 signatures, slow corner, before placement | 0 ps or more at 2.604 ns | +732.6 ps in to register (`cut_ack_i` to the sequencer's clock enable), +1,547.5 ps register to register, +751.0 ps register to output (`pd_ready_o`) | `make synth-lbist` |
| worst hold slack, same, fast corner, before placement | 0 ps or more | +118.1 ps in to register, +27.6 ps register to register, +25.2 ps register to output | `make synth-lbist` |
| cells and flops, same configuration | about 2,800 flops, under 20,000 cells | 18,571 cells and 3,333 flops (see known issues): register file 6,348 and 1,129, stream 5,156 and 1,056, compactor 3,123 and 577, decompressor 1,745 and 320, session 1,451 and 153, sequencer 748 and 98 | `make synth-lbist` |
| routed logic BIST block, same configuration | every net routed, no router DRC violation | 0 of 19,720 nets unrouted, 0 DRC and 0 antenna violations, 20,680 standard cells on 2,878 um^2 (38 % utilization) | `make pnr-lbist` |
| worst setup slack, routed logic BIST block, slow corner | 0 ps or more at 2.604 ns | +285.4 ps in to out (`rst_ni` to `cut_clk_en_o`), +743.3 ps in to register, +1,612.9 ps register to register, +648.0 ps register to output, TNS 0 | `make pnr-lbist` |
| worst hold slack, routed logic BIST block, fast corner | 0 ps or more | +21.3 ps register to register, +66.8 ps in to register, +114.9 ps register to output, +165.6 ps in to out, TNS 0 | `make pnr-lbist` |
| gate-level reset from X in Icarus, logic BIST layout build | every control output known after release, every core-side output at its mission value, APB read in the first cycle | pass on the synthesized and the routed netlist, 1,732 checks each | `make gl-reset-lbist` |
| gate-level top-level test, logic BIST layout build (three pseudo-random sessions, one passing and two with a stuck-at fault, and four deterministic sessions with masks, stalls, a wrong header and an abort) | pass, checked against the reference model | pass on the RTL, the synthesized netlist and the routed netlist, 7 sessions and 180 checks each | `make gl-test-lbist` |
| RTL line and branch coverage of the logic BIST block, its test-plan and checker cover points | 90 %, every cover point hit | at least 96.6 % lines and 96.2 % branches, 28 of 28 test-plan cover points, 64 of 66 checker cover points with the other 2 excluded with their reasons; merged from the 2-core CI run's data of the final RTL without its three DET_EN = 0 runs, which had not run yet (see known issues) | `make coverage` |
| mission values outside a session, dead cycles around scan-enable changes, request only after the acknowledge is low | proved, bounded proofs with their depth | proved by abc pdr (unbounded) and k-induction at depth 8 on small fields and depth 20 on wide fields (dead cycles 1 to 15, SHIFT_DIV up to 16) | `make formal` |

## Known issues

- `make ci` misses its 90-minute limit on 2 cores. A run of the release 1.3 tree on a clean clone with `taskset -c 0,1` and an empty HOME, while the logic BIST layout ran on the other six cores, had finished the 21 proofs and 57 of the 61 mutants but started only 132 of its 158 test runs after 90 minutes, and was not followed to its end. Meeting the limit needs shorter runs in `make test`, with the full runs in `make regress`, which this revision does not do. The 2-core run was not repeated on release 1.3.1, which adds three repair test runs of a few seconds each and no build. A profile of every recipe at 4 jobs, on a tree without the logic BIST probe tests and the 96-bit build, took 8,513 CPU s against 14,121 s before the build changes described under Build and test, and put the longest chain (the 128-array build and its fairness run) at about 12 minutes, so an 8-core run should take about 20 minutes. The two 2,000,000-cycle fairness runs at 128 arrays run in `make regress` and were not rerun on this revision. Verilator's multithreading was tried on the 128-array build in release 1.1 and ran a 40,000-cycle window in 576 s against 25 s on one thread, so it is not used.

Logic BIST block:

- The block has 3,333 flops at 256 chains with deterministic mode (`make synth-lbist`), against the plan's estimate of about 2,800, after one cut of its area. The estimate leaves out the static MASK register (256 flops) and counts about 150 counter flops where the specification's own counters take 168. The expected-signature table and the two-entry mask queue hold 1,024 of them, and the data FIFO of M + 4 words (396) is what keeps a source at one record per pattern period from stalling a load. The cells, 18,571, are under the budget of 20,000, but the session's count moved between 1,403 and 1,710 cells from one synthesis run to another as the units around it changed.
- `make coverage` was not run to its end on the final RTL of the logic BIST block. Its figures (96.6 % lines, 96.2 % branches) were merged by scripts/coverage.py from the 2-core CI run's data before its three DET_EN = 0 runs had finished, so they are a lower bound.
- Two checker cover points are excluded in dv/coverage/exclusions.txt with their reasons: the saturation of SESSIONS, FAILS and ABORTS, which needs 2^32 - 1 session ends, and a checkpoint strobe after a stop, which the sequencer never gives. The saturation is asserted on every increment but never reached in a run.
- Mutant M55 (the reset value of the stream's ready register) is waived, because `pd_ready_o` is gated by `rst_ni` and by the session window, which stays closed until that register has been rewritten. M50 is proved equivalent by `make mutants` at one configuration (100 chains on a 32-bit MISR). M59 was drawn with `lbist_meets` and is caught by `lbist_cfg_check`, which its row names. M60 was redrawn on the register file's start strobe after the area cut removed the STATUS copy that it first hit.
- The testbench's tasks are kept out of line with Verilator's `no_inline_task`, because inlining every call made the C++ of the testbench six times larger and its build four times longer. Such a task reads the testbench's signals by reference, which Verilator warns of (IMPURE, switched off for these builds and reported by `verilator --lint-only` on the testbench). Verilator 5.052 once stopped with a double free in a probe whose loop body with waits declared a local of a struct type, and the probe was rewritten around it.
- The encoding target is measured on 40 cubes at 2 % care bits and 20 each at 1 % and 5 %, all encoded. The solver's cube search for the top-up patterns handles CAPTURE 1 only, and `lbist_t_detect` runs 12 pseudo-random patterns per fault and does not bound the number of faults predicted to fail.
- The core model evaluates each capture with its own code, but it takes the gate list, the fault list and the mask rule's chain set from the reference model's netlist class, so an error in the netlist's generator or in the mask rule would affect both alike. The core model holds its flops in mission cycles instead of running a mission function.
- The stream rate rule holds only for loads of at least M + 4 - G shifts (G the gap) and for records no longer than a pattern, which the specification states. At 512 chains a SHIFT_LEN of 16 or less makes steps wait. The reference model has no behaviour for a chain longer than SHIFT_LEN, which the specification leaves to the user.
- `pd_ready_o`, `pslverr_o` and the four core-side control outputs pass through one gate after their registers (the session window, the busy refusal and the reset gating of the specification).
- The tests read STATUS in the CHECK cycle, but not APPLIED, CYCLES, CHECKPOINTS or FAIL_SIG, so that these read 0 from CHECK on rests on the RTL alone.
- A register read returns the value of its first access-phase cycle, so STATUS.DONE reads 0 in a transfer whose PREADY cycle is the one in which `done_o` rises. IRQ_STATUS and the counters follow `done_o` by one cycle, as the specification states.
- The mission-safety proofs assume the configuration steady from CHECK to the end of RELEASE, which rests on the register file's refusal of configuration writes and is not proved with them. `chain_si_o` is not in the proofs. No build has NUM_CHAINS between 2 and 511 that leaves the last mask word part-filled, except the 100-chain build.
- The stream unit's data FIFO and mask queue words are not reset, as the specification states, and a reset from X (`make gl-reset-lbist`) leaves them unknown inside the block while every port is known.
- PASSED needs every compared checkpoint to match and no stop, but the session does not check that COMPARED equals the number of checkpoints that the configuration gives. A sequencer fault that dropped a checkpoint would pass. No such fault is known.
- No directed test holds the block reset for exactly one cycle. Two session checker properties over `$past` fired after such a reset in a random equivalence run of the area cut and were corrected, and the design behaved as specified.
- The gate-level tests have no SDF timing, and the Verilator runs are 2-state. The deterministic sessions at gate level cover masks, stalls, a wrong header and an abort, but no starved stream, short record or SHIFT_DIV above 1.

Repair block:

- The analyzer has 3,918 flops at 8 slots against the plan's estimate of about 2,500 (`make synth-repair`). The estimate counted only the sub-analyzers (52 bits each, 2,496 at 8 slots). The slots also keep the table row read at BEGIN, their memory tags and the state of the END selection, and the stages ahead of the state stage carry the 144-bit mask.
- The routed repair block meets hold at the fast corner by +20.9 ps, on the write data of a table macro, with the hold repair margin of 40 ps set in syn/config_repair.mk (`make pnr-repair`). That margin is small, and a new layout can lose it.
- Mutant M36 names `repair_ana_stream`, whose watchdog stops the mutant's hang after 400,000 cycles where `repair_ana_exact` took 4,000,000, and M35 names `repair_e2e_flow`, which catches it after the first analysis. Both rows first named the test of their draw.
- Mutants M43 and M45 were drawn with the test of their unit's draw (`repair_e2e_flow` and `repair_regs`), which did not catch them. They are caught by `repair_verify` (a verify failure moves FUSE_NEXT) and `repair_lock` (UNLOCK with partial strobes), which their rows now name.
- The boot at 128 memories of the longest segment takes 54,733 cycles, 2 % under the specification's 56,000. The boot time grows with the chain length and the fuse read time, so a slower READ setting than the reset value can exceed it.
- The analyzer's flops, counted from the RTL at 8 slots: the sub-analyzers 2,496, each slot's copy of its table row 568, the two front registers of the stream 334, the reduction stage 265, the state stage 63, the result and write registers 83, and control. Reading the row again at END instead of keeping it would save 568 flops for one more table-port cycle per END. Nothing was cut.
- Only CHAIN_DIV 1 (`make test-repair_div1`), 2 (the small build of `make test-repair_boot`) and 4 (the 128-memory builds) are in the tests. Boots at CHAIN_DIV 3 and 16 were run once in builds outside the test list, so no figure is given for them. The testbench waits at most 200,000 cycles for a boot and applies the 56,000-cycle limit at every CHAIN_DIV, so it cannot run a large build at CHAIN_DIV 16. The mixed 128-memory image was run once at CHAIN_DIV 1 outside the test list, with shifts 1 to 4 cycles apart next to short segments, which is wider than the rule the specification states for CHAIN_DIV 1.
- The rate check of the flow testbench (`+shift_rate`) excuses any late shift whose bit, or the bit of the shift before, lies in a segment of fewer than four bits, on either side of the chain. That is wider than the specification's rule for the first pass of a boot. The check that `chain_so_o` changes only in a shift cycle at CHAIN_DIV 1 has no negative test.
- Rules no test checks: the saturation of the repair block's 32-bit counters (the register-file checker asserts it on every increment, but no run reaches it), a command refused with CMD_SLOT_OPEN while a record is still inside the analyzer after its slot has closed, the truncation of image addresses to RB or IB bits, and the exact one-cycle stall when a table-window read goes ahead of a BEGIN or END. STATUS.SLOTS is checked every cycle only from below (`make test-repair_ana_stream`), against the open slots and the ENDs still owing their write, so a count that stays too high between two quiet points is not caught. `make test-repair_slots_ready` samples SLOTS from the third cycle after the BEGIN is taken, because an APB read cannot start earlier. No end-to-end test meets a fuse word that is not blank, so the end-to-end model's rule for it has not run, and the stuck-at-1 fuse cell is used only by `make test-repair_pgm_not_blank`. The specification gives no latency from STATUS.STATE returning to IDLE to `fs_ready_o` rising.
- The constraints at CHAIN_DIV 1 were checked once with OpenSTA on the 8-slot synthesized netlist, outside the tree: both chain hops were timed as single-cycle paths, and at CHAIN_DIV 4 the chain checks were the same as before the multicycle lines became conditional. No synthesis or layout is built at CHAIN_DIV 1.
- The top does not reject parameters outside their ranges (NUM_MEMS 1 to 128, NUM_SLOTS 1 to 16, FUSE_WORDS a power of two from 16 to 1,024, CHAIN_DIV 1 to 16) at elaboration.

Transparent BIST block:

- `make synth` at 128 arrays misses its hold target before placement by 1.5 ps at the fast corner: a register drives the write data of a 256x34 fakeram7 macro through too little delay (68.5 ps against the macro's 70 ps hold time). The target is checked on the netlist before clock-tree synthesis and hold repair, which add the buffer such a path needs. The routed reduced build, where hold is repaired, meets hold with +15.2 ps. The full run took 1 h 39 min (NUM_CORES=2).
- Every tile is above the plan's flop budget of about 4W + 135 (200 flops at W = 8 against 167, 769 at W = 144 against 711, `make synth`). The real cost is nearer 4W + 230: the signature unit is 3W + 16, the wrapper W + 43, the sequencer about 100 and the leaf 73 before synthesis merges its configuration registers across tiles.
- Mutant M10 (reset value of `fetch_down_q`) is waived because the register is loaded at every restore fetch before it is read, so its reset value is never observed. Mutants M16 and M18 are equivalent to the design, and `make mutants` proves both with Yosys: M16 by induction on a miter of the outputs at the eight array counts the project builds, because the extra iteration writes tree entries that no output reads, and M18 with equiv_simple over every register, at the default parameters only. Mutant M12 left the table because Verilator never finished elaborating it, and M31 was drawn in its place. M06 was redrawn on the leaf's decode line after the leaf began to compare the array number on the way in, and M04 on the same condition of `first_phase` after that function was given a single exit.
- The saturation of the 32-bit RUN_COUNT, ABORT_COUNT and FAIL_COUNT counters and of CONSEC_ABORTS is tested only in the register unit bench (`make test-regs`), which preloads one counter of each kind a few counts below its top by a hierarchical write and then counts up with real events.
- The RESTORING decode in `obm_scheduler.sv` still skips an array that is in flight or started in the same cycle. The settle window rules out both, and the controller checker now asserts that neither happens, so the guard is defensive only.
- The 128-array tests run one seed each. The scheduler model's tree delay (2 + 2 x levels cycles) is an estimate, and the status test compares the first sixteen decisions per domain within one, because tie-breaking depends on decision timing.
- The top-level tests of domains without arrays run on a build whose empty domains are 2 and 6, between populated ones. No top-level build leaves the last domain empty. The in-flight sums are checked exactly only in cycles with no START or terminal event nearby, because the RAM ports do not show those cycles. While a run starts or ends, the register reads are only bounded.
- No test writes ones to the ARRAY_DUE bits of absent arrays, and none lowers STARVE_LIMIT below a count that is already there (the register unit test sets it equal to the saturated count of 255). The system testbench takes L of the settle window from `obm_tree_levels`, the function the RTL uses, so L is not checked independently.
- The tile testbench still reads a few internal signals by hierarchical name, for checks of internal timing that the ports do not show (DR-3, DR-20, DR-21 and the abort race).
- The reference model's restore order assumes no mission write to the edge word during the restore. The tests that make such writes check access counts and memory contents only.
- A port that is never idle with a queuing master cannot be given a forced slot, because of the backlog-drain rule. A restore there parks (PARKED) and resumes at the next START, as specified.
- In base runs the read-coupling faults are caught less often (CFrd 27.5 %, CFir 57.5 %, CFrr 72.5 %, RRF 90 %), because the extension is what targets them. CFrr in extended runs is 82.5 %.
- The gate-level tests have no SDF timing. The flop models are given a 10 ps clock-to-output delay at build time, because the PDK's models have none once their specify blocks are dropped, and a flop feeding a flop directly then races in simulation. Without it the test fails on the synthesized netlist: the command register's array bits reach the tree node one edge early and every START decodes as array 0.
