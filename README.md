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

This tree is not yet release 1.0. Every feature is built and no data corruption
or hang is known in simulation, but the layout misses hold at the fast corner
and has not been run on this revision of the RTL (see Known issues).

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
| `make test` | every self-checking unit and top-level test, fixed seeds, random initial state, assertions on, from 1 to 128 arrays |
| `make test-<name>` | one test, for example `make test-wrapper` |
| `make elab` | Yosys reads the whole design on every build option and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | SymbiYosys proofs of the wrapper invariants at 8 words of 4 bits |
| `make coverage` | merges the line, branch and cover-point data that the test runs wrote, against the exclusions in dv/coverage/exclusions.txt |
| `make mutants` | applies each one-line mutant of dv/mutants/mutants.tsv (deliberate test bugs) to a copy of the tree and runs the test that must catch it, or proves it equivalent with eqy |

Every test binary is built once. The builds that reach RTL lines count
coverage, so `make coverage` only merges what `make test` left behind. The
128-array builds and the fairness build are left uncovered, because the
counters slow their long runs two to three times and they reach nothing the
other builds miss.

Outside the continuous integration (FLOW_HOME must point at the OpenROAD flow):

| target | what it does |
|---|---|
| `make model` | the two Murphi models of the wrapper protocol (Debian package rumur) |
| `make synth` | ASAP7 synthesis of a 128-array configuration, its timing report by path group, and cells and flops per tile |
| `make pnr` | the stock OpenROAD flow on the reduced 4-array configuration, and its timing at both corners |
| `make gl-test` | one top-level test (base run, abort by a mission write with its restore, mission reads throughout) on the RTL of the reduced build and then on its netlist |
| `make gl-reset` | the netlist of the reduced build started from X in Icarus, both resets held, every control output known after release, and a mission write and read in the first cycles |
| `make gl-synth` | synthesis of the reduced build alone, for the gate-level targets |

The gate-level targets take the routed netlist of `make pnr` when there is one
and the synthesized netlist otherwise, and print which. `NETLIST=<file>`
chooses another.

File lists: rtl/obm.f is the design, rtl/obm_chk.f the bound checkers,
rtl/obm_ram_generic.f the generic RAM model and syn/obm_ram_asap7.f the ASAP7
RAM mapping with the project's own simulation models of the fakeram7 macros.

## Measured results

Each figure below was printed by the make target in its row, on fixed seeds.

| figure | target | measured | make target |
|---|---|---|---|
| longest mission wait, random traffic suite (queuing and non-queuing masters) | at most 1 cycle | 1 cycle | `make test-sys_mission` |
| longest mission wait, queuing master at 90 % load with forced slots (DR-10) | at most 1 cycle | 1 cycle | `make test-top_mission` |
| base run, 4,096 words, 90 % uniform random mission reads | at most 650,000 cycles | 566,576 cycles | `make test-sys_progress` |
| extended run, same conditions | at most 850,000 cycles | 735,046 cycles | `make test-sys_progress` |
| domain shares, 18 arrays, weights 1 to 8, cap 4, saturated, 2,000,000 cycles | within 5 points of 2.78 to 22.22 % | 2.78, 5.57, 8.34, 11.11, 13.87, 16.68, 19.44, 22.21 % | `make test-sys_fair_w8` |
| domain shares, one weight-16 and seven weight-1 domains | 69.57 % and 4.35 %, within 5 points | 69.42 % and 4.35 to 4.38 % | `make test-sys_fair_mix1` |
| domain shares, seven weight-16 and one weight-1 domain, 256-word arrays | 14.16 % and 0.88 %, within 5 points | 14.13 to 14.18 % and 0.93 % | `make test-sys_fair_mix2` |
| domain shares, 128 arrays, weights 8, 1, 7, 5, 6, 4, 3, 2, cap 4, saturated, 2,000,000 cycles | within 5 points of 22.22, 2.78, 19.44, 13.89, 16.67, 11.11, 8.33, 5.56 % | 22.21, 2.77, 19.47, 13.88, 16.65, 11.11, 8.35, 5.55 % (model within 0.03 points) | `make test-sys128_fair_cap4` |
| same at cap 16 | same | 22.22, 2.77, 19.43, 13.89, 16.67, 11.11, 8.34, 5.56 % (model within 0.01 points) | `make test-sys128_fair_cap16` |
| most arrays in flight, counted from START to the terminal event at the tree root | the cap | 4 at cap 4, 16 at cap 16, 1 at cap 1 | `make test-sys128_fair_cap4`, `-cap16`, `make test-sys128` |
| bist reset with 16 dirty maps at cap 16, 128 arrays | 16 RESTORING, each ends ABORTED (bist reset), at most 16 in flight, no START in the settle window (288 cycles) | as specified, first START 450 cycles after release | `make test-sys128_restore` |
| terminal events per START at the tree root, 128 arrays, disables with every slot full | exactly one | exactly one (178 STARTs), every map clean, every word holds its last mission-written value | `make test-sys128_disable` |
| single SAF, TF and different-word CFst and CFid detected | at least 99 % of 5,000 | 100.00 % (5,000 of 5,000) | `make test-top_detect` |
| false fails over fault-free runs | 0 | 0 of 128 runs | `make test-top_detect` |
| same-word CFst detected after ten runs with fresh backgrounds | at least 90 % | 93.8 % (150 of 160), theory 1-(3/4)^10 = 94.4 % | `make test-top_detect` |
| read faults detected in extended runs (40 of each) | reported | RDF, DRDF, IRF, RRF, CFrd, CFir, CFds 100 %, CFrr 85 % | `make test-top_detect` |
| reads and writes per run at n = 64, 100, 128 and 4,096 | 10n and 4n base, 14n and 4n extended | exact | `make test-top_mission`, `make test-tile_d4096_w144` |
| wrapper invariants at 8 words of 4 bits | proved | proved by k-induction and PDR | `make formal` |
| one-line RTL mutants of dv/mutants/mutants.tsv | 30, at most two waived | 27 caught, 1 proved equivalent with eqy (M18), 2 waived (M10, M16), 0 survived | `make mutants` |
| RTL line and branch coverage over the tests, and the test plan's cover points | 90 %, every cover point hit | 99.8 % lines (996 of 998), 99.7 % branches (368 of 369), 41 of 41 cover points | `make coverage` |
| `make ci` wall time on a clean clone | within 30 minutes on 8 cores, within 90 minutes on 2 cores | 48 min 10 s on 4 cores (`taskset -c 0-3 make -j4 -k ci`, beside a layout run on the other four), all targets passed; 8 and 2 cores not measured (see known issues) | `make ci` |
| worst setup slack, 128 arrays, slow corner, before placement | 0 ps or more at 2.604 ns | -27.4 ps in to register (36 macro write enables of one 3,000-word array), +282 ps register to register, +740 ps register to output, before the per-bank gating described under known issues | `make synth` |
| worst hold slack, 128 arrays, fast corner, before placement | 0 ps or more | -1.5 ps register to macro write data, +85 ps in to register, +25 ps register to output | `make synth` |
| cells, flops and macros, 128 arrays | reported | 734,394 cells, 123,525 flops, 669 fakeram7 macros | `make synth` |
| flops per tile, without RAM storage | about 4W + 135 | 199 at W = 8 (budget 167), 769 at W = 144 (budget 711), every tile over | `make synth` |
| cells of the reduced 4-array build | 40,000 or fewer for one layout run | 49,099 (controller about 35,900) | `make pnr` (synthesis step), `make -C syn synth-units` |
| routed reduced build, 4 arrays (layout run of the revision before the array-number port and the per-bank RAM gating) | every net routed, no router DRC violation | every net routed, 0 DRC and 0 antenna violations | `make pnr` |
| worst setup slack, routed reduced build, slow corner | 0 ps or more at 2.604 ns | +363.7 ps, TNS 0 | `make pnr` |
| worst hold slack, routed reduced build, fast corner | 0 ps or more | -12.0 ps (register to the write-data pins of the 256x32 macro), TNS -1,068 ps | `make pnr` |
| gate-level reset from X in Icarus, routed reduced build | every control output known, first-cycle write read back | pass, 2,026 checks | `make gl-reset` |
| gate-level top-level test, reduced build | pass | pass on the RTL, the synthesized netlist and the routed netlist (20,039 checks each) | `make gl-test` |

The same-word CFst rate after r runs (`make test-top_detect`) follows 1-(3/4)^r:

| r | 1 | 2 | 3 | 4 | 5 | 6 | 7 | 8 | 9 | 10 |
|---|---|---|---|---|---|---|---|---|---|---|
| measured % | 22.5 | 42.5 | 53.8 | 61.9 | 71.9 | 76.9 | 84.4 | 90.6 | 92.5 | 93.8 |
| theory % | 25.0 | 43.8 | 57.8 | 68.4 | 76.3 | 82.2 | 86.7 | 90.0 | 92.5 | 94.4 |

`make pnr` takes a reduced configuration of 4 arrays (64x8 and 100x13 in flops,
128x64 and 256x32 on one fakeram7 macro each) in domains 0 to 3 through the
stock OpenROAD flow.

The controller is about 35,900 of the reduced build's 49,099 cells
(`make -C syn synth-units`), because its size is set by the eight domains and
not by the four arrays. The domain selection unit alone is 14,817 cells: eight
charge registers with their stride multiplies, eight 48-bit pass adders with
the clamp and offset, and two three-stage eight-way minimums (735 flops
between them). The 16-entry fail log is 4,854 cells (882 flops), and the APB
registers and results unit are about 8,300 together. A smaller controller is
possible without changing any specified behaviour: logic for a domain that
holds no array can be left out and the per-domain in-flight counts sized to the
largest domain. A trial of that change brought the controller to about 25,300
cells and the reduced build to 37,088 (synthesis only), but it is not in this
tree, because it has not been through the full regression. A shallower fail log
(FAIL_LOG_DEPTH 8 or 4) or FAIL_LOG_EN = 0 saves a further 2,300 to 4,800 cells.

## Known issues

- `make synth` has missed 2.604 ns on both of its full runs. The first gave -575 ps, which registering the bank select removed. The second, on the RTL before the per-bank gating below, gave -27.4 ps in to register at the slow corner before placement: the mission request of a 3,000-word array reaches the write enables of its 36 fakeram7 macros through one unbuffered gate (180 fF, 1,183 ps). The ASAP7 mapping now gates the write enable and word address per bank, as it already gated the chip enable. A 4-array trial build of the deepest shapes measured +659 ps after that change against +112 ps before, but the 128-array build has not been rerun (one run takes about 2 h 20 min).
- The same `make synth` run shows -1.5 ps hold slack at the fast corner on the write-data pins of the macros, before clock-tree synthesis and hold repair. It has not been measured after placement at full size.
- `make pnr` routed the reduced build with no DRC violation and met setup, but missed hold at the fast corner by 12.0 ps on the write-data pins of the 256x32 macro, which the fetched-word register reaches through one gate (TNS -1,068 ps). The fix is not made yet. The earlier attempt stopped after global routing with -148 ps setup on the reset path, which the 20 % reset budget removed. The layout ran on the revision before the array-number port and the per-bank RAM gating, so neither is laid out, and `make pnr` prints its figures with grep, which does not yet fail on every missing report section.
- The gate-level targets passed on the synthesized and routed netlists of the layout run above, whose RTL is the revision before the array-number port and the per-bank RAM gating, and they have no SDF timing. The two flop arrays of the top-level test are aborted after a fixed time rather than at a known point of the run.
- Every tile is above the plan's flop budget of about 4W + 135 (199 flops at W = 8 against 167, 769 at W = 144 against 711, `make synth`). The real cost is nearer 4W + 230: the signature unit is 3W + 16, the wrapper W + 43, the sequencer about 100 and the leaf up to 86 before synthesis merges its configuration registers across tiles.
- `make ci` has not been timed on 8 cores or on 2 cores for this revision. The first 2-core run (`taskset -c 0,1 make -j2 -k ci` on a clean clone) was void, because a system testbench file did not build on the smaller system configurations. The only complete run of the fixed revision took 48 min 10 s on 4 cores while a layout run used the other four. From the CPU time of each build and run, `make -j8 ci` is estimated at 20 to 25 minutes and the 2-core run at 75 to 85 minutes, inside the 90-minute limit with little margin: the two 2,000,000-cycle fairness runs at 128 arrays take about 18 CPU minutes each (about 1,800 cycles a second).
- Mutant M10 (reset value of `fetch_down_q`) is waived because the register is loaded at every restore fetch before it is read, so its reset value is never observed. Mutant M16 (an extra iteration in the lowest-set-bit tree) is waived as equivalent: a Yosys SAT miter of the mutated module against the original proves it, but eqy's partition step did not finish on it. Mutant M12 left the table because Verilator never finished elaborating it, and M31 was drawn in its place.
- Verilator 5.052 counts 0 for an `if` or `case` arm that ends in a `return` inside a function, so the CAP and WEIGHT clamps of `obm_apb_regs.sv` (lines 52 and 53) and the march position functions of `obm_march_seq.sv` (lines 96 and 100 to 113) are excluded from line coverage. The cover points that show their values (CAP and WEIGHT 0 and above 16, every phase and compare point) are hit. Rewriting those functions with one exit would let the lines count. The checker cover point at `obm_ctrl_chk.sv` line 61 is never hit.
- The 128-array tests run one seed each. The scheduler model's tree delay (2 + 2 x levels cycles) is an estimate, and the status test compares the first sixteen decisions per domain within one, because tie-breaking depends on decision timing.
- The full-size mission reset test forces one array's mission bus for two cycles, because the system testbench's mission master leaves reset together with the port and cannot present a request in the first cycle after it.
- The tile testbench still reads a few internal signals by hierarchical name, for checks of internal timing that the ports do not show (DR-3, DR-20, DR-21 and the abort race).
- The reference model's restore order assumes no mission write to the edge word during the restore. The tests that make such writes check access counts and memory contents only.
- A port that is never idle with a queuing master cannot be given a forced slot, because of the backlog-drain rule. A restore there parks (PARKED) and resumes at the next START, as specified.
- In base runs the read-coupling faults are caught less often (CFrd 25 %, CFir 65 %, CFrr 60 %, RRF 92.5 %), because the extension is what targets them. CFrr in extended runs is 85 %.

