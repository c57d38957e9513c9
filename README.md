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
  counters and interrupts.
- Build options EXTENDED_EN, FORCED_SLOT_EN and FAIL_LOG_EN remove their logic.

The specification is [doc/interface.rst](doc/interface.rst), the
microarchitecture is [doc/design.rst](doc/design.rst) and the design review
table is [doc/design_review.rst](doc/design_review.rst). Software uses
[sw/obm_regs.h](sw/obm_regs.h).

## Build and test

You need Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and eqy
with Yices, GNU make, gcc and Python 3 (ccache is used when installed). The
continuous integration (.ci/run) runs exactly this command:

    make -j$(nproc) -k ci

It runs these targets, which you can also run alone:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `obm_top`, default build and each build option at 0 (waivers in rtl/lint.vlt, each with its reason) |
| `make test` | every self-checking unit and top-level test, fixed seeds, random initial state, assertions on |
| `make test-<name>` | one test, for example `make test-wrapper` |
| `make elab` | Yosys reads the whole design on every build option and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | SymbiYosys proofs of the wrapper invariants at 8 words of 4 bits |
| `make coverage` | line and branch coverage of rtl/ and the test plan's cover points, exclusions in dv/coverage/exclusions.txt |
| `make mutants` | applies each one-line mutant of dv/mutants/mutants.tsv (deliberate test bugs) to a copy of the tree and runs the test that must catch it, or proves it equivalent with eqy |

Outside the continuous integration:

| target | what it does |
|---|---|
| `make model` | the two Murphi models of the wrapper protocol (Debian package rumur) |
| `make synth` | ASAP7 synthesis of a 128-array configuration and its timing report |
| `make pnr` | the stock OpenROAD flow on a reduced 4-array configuration |

File lists: rtl/obm.f is the design, rtl/obm_chk.f the bound checkers,
rtl/obm_ram_generic.f the generic RAM model and syn/obm_ram_asap7.f the ASAP7
RAM mapping with the project's own simulation models of the fakeram7 macros.

## Measured results

Each figure below was printed by the make target in its row, on fixed seeds.

| figure | target | measured | make target |
|---|---|---|---|
| longest mission wait, random traffic suite (queuing and non-queuing masters, 8,004,837 accesses) | at most 1 cycle | 1 cycle | `make test-sys_mission` |
| longest mission wait, queuing master at 90 % load with forced slots (DR-10) | at most 1 cycle | 1 cycle | `make test-top_mission` |
| base run, 4,096 words, 90 % uniform random mission reads | at most 650,000 cycles | 566,576 cycles | `make test-sys_progress` |
| extended run, same conditions | at most 850,000 cycles | 735,046 cycles | `make test-sys_progress` |
| domain shares, weights 1 to 8, cap 4, saturated, 2,000,000 cycles | within 5 points of 2.78 to 22.22 % | 2.78, 5.57, 8.34, 11.11, 13.87, 16.68, 19.44, 22.21 % | `make test-sys_fair_w8` |
| domain shares, one weight-16 and seven weight-1 domains | 69.57 % and 4.35 %, within 5 points | 69.42 % and 4.35 to 4.38 % | `make test-sys_fair_mix1` |
| domain shares, seven weight-16 and one weight-1 domain, 256-word arrays | 14.16 % and 0.88 %, within 5 points | 14.13 to 14.18 % and 0.93 % | `make test-sys_fair_mix2` |
| single SAF, TF and different-word CFst and CFid detected | at least 99 % of 5,000 | 100.00 % (5,000 of 5,000) | `make test-top_detect` |
| false fails over fault-free runs | 0 | 0 of 128 runs | `make test-top_detect` |
| same-word CFst detected after ten runs with fresh backgrounds | at least 90 % | 93.8 % (150 of 160), theory 1-(3/4)^10 = 94.4 % | `make test-top_detect` |
| read faults detected in extended runs (40 of each) | reported | RDF, DRDF, IRF, RRF, CFrd, CFir, CFds 100 %, CFrr 85 % | `make test-top_detect` |
| reads and writes per run at n = 64, 100, 128 and 4,096 | 10n and 4n base, 14n and 4n extended | exact | `make test-top_mission`, `make test-tile_d4096_w144` |
| wrapper invariants at 8 words of 4 bits | proved | proved by k-induction and PDR | `make formal` |
| one-line RTL mutants of dv/mutants/mutants.tsv | 30, at most two waived | 27 caught, 1 proved equivalent with eqy (M18), 2 waived (M10, M16) | `make mutants` |
| RTL line and branch coverage over the tests, and the test plan's 36 cover points | 90 %, every cover point hit | 98.8 % lines, 96.1 % branches, 36 of 36 cover points | `make coverage` |
| worst setup slack, 128 arrays, slow corner, before placement | 0 ps or more at 2.604 ns | -575 ps (in to register), -275 ps (register to register), measured before the fix described under known issues | `make synth` |
| flops per tile, without RAM storage | about 4W + 135 | 201 at W = 8, 771 at W = 144 | `make synth` |

The same-word CFst rate after r runs (`make test-top_detect`) follows 1-(3/4)^r:

| r | 1 | 2 | 3 | 4 | 5 | 6 | 7 | 8 | 9 | 10 |
|---|---|---|---|---|---|---|---|---|---|---|
| measured % | 22.5 | 42.5 | 53.8 | 61.9 | 71.9 | 76.9 | 84.4 | 90.6 | 92.5 | 93.8 |
| theory % | 25.0 | 43.8 | 57.8 | 68.4 | 76.3 | 82.2 | 86.7 | 90.0 | 92.5 | 94.4 |

`make pnr` takes a reduced configuration of 4 arrays (64x8 and 100x13 in flops, 128x64 and 256x32 on one fakeram7 macro each) in domains 0 to 3 through the stock OpenROAD flow.

## Known issues

- `make synth` missed 2.604 ns on its one full run: -575 ps in to register and -275 ps register to register at the slow corner before placement, on the path from the mission request and the map boundary through the write-back check into the bank select of the ASAP7 RAM mapping (an unbuffered net with 38 loads). The bank select now loads every cycle, which takes the write enable off that path, but the full run (about 1 h 45 min) has not been repeated, so the fix is not measured.
- Every tile is above the plan's flop budget of about 4W + 135: 201 flops at W = 8 (budget 167) and 771 at W = 144 (budget 711), measured by `make synth` before the last RAM mapping change. The signature unit alone is 3W + 16.
- `make pnr` has not completed a run. After global routing the reduced build showed -148 ps setup slack from `bist_rst_ni` to `pready_o` and `pslverr_o`, with a reset input budget of 50 % of the period. The constraints now give resets 20 %, because they come from a synchronizer flop, and this has not been rerun. The reduced build has about 48,500 cells, above the 40,000-cell guide, because the controller alone has about 36,000. The gate-level test of the routed netlist (one top-level test, and reset from X in Icarus) has not been run.
- Mutant M10 (reset value of `fetch_down_q`) is waived because the register is loaded at every restore fetch before it is read, so its reset value is never observed. Mutant M16 (an extra iteration in the lowest-set-bit tree) is waived as equivalent: a Yosys SAT miter of the mutated module against the original proves it, but eqy's partition step did not finish on it. Mutant M12 left the table because Verilator never finished elaborating it, and M31 was drawn in its place.
- The coverage run does not count `obm_march_seq.sv` lines 96 and 100 to 113 as hit, although every value they produce is seen by the cover points. `obm_scheduler.sv` line 357 (a START held in the issue stage) and the CAP and WEIGHT clamps in `obm_apb_regs.sv` (lines 52 and 53) are not reached by any test. `make coverage` rebuilds every test with coverage on and takes the longest of the CI targets.
- `make ci` took 39 minutes on a clean clone on an 8-core machine, above the half-hour aim. The coverage builds and the mutant builds take most of it.
- The scheduler testbench runs 32 arrays and the system tests 18, so the scheduler at 128 arrays is only elaborated, linted and synthesized. The network is tested at 128 arrays.
- The tile testbench reads internal signals of the tile by hierarchical name, so renaming them breaks it.
- A port that is never idle with a queuing master cannot be given a forced slot, because of the backlog-drain rule. A restore there parks (PARKED) and resumes at the next START, as specified.
- In base runs the read-coupling faults are caught less often (CFrd 25 %, CFir 65 %, CFrr 60 %, RRF 92.5 %), because the extension is what targets them. CFrr in extended runs is 85 %.
