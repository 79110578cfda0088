# Elwha-DBA

Elwha-DBA is the upstream burst scheduler of a 25G-class TDM PON OLT, written
in SystemVerilog. It serves 1,024 allocation queues across 256 ONUs, builds one
upstream bandwidth map per 125 us frame and channel with one-word grant
resolution, hands each map to the downstream framer two to eight frames ahead,
and drives the burst-mode receiver strobes on the word at which each burst
arrives. The core runs at 575 MHz and the PHY word clock at 388.8 MHz
(48,600 64-bit words per frame).

```
                 AXI4-Lite                    PPS, ToD load/step/slew/trim
                     |                                    |
              +------v------+                      +------v------+
              |  elw_regs   |<----- frame tick ----|   elw_tod   |  word domain
              +------+------+       snapshots      +------+------+
  reports            | tables, build start                | frame, word
 --------> elw_rpt --+--> elw_dba <--> elw_sla            |
                     |       |  ^                          |
  DU requests        |   sweep  | refunds                  |
 --------> elw_cts <-+-------v--+------+                   |
  verdicts <----     |   elw_plc  (per channel) <-- elw_rng (per channel)
                     |       | map records               ^
                     |   elw_map  (per channel) ---------+ commits
  grant maps <-------+-------|                             
                     |       | expected arrivals (async FIFO)
                     |       v                              
                     |   elw_brx  (per channel) --> rx strobes, delimiter window
                     |       | residuals, misses (async FIFO)
                     +--> elw_evt --> counters, event FIFO, irq_o
```

## Features

- Single build (one channel) and dual build (two channels with bonded
  accounting), chosen by `NUM_CHANNELS`.
- Tiered allocation: fixed grants from a periodic table, assured service on
  a service interval of 1, 2, 4 or 8 frames chosen at commit so that every
  queue of a phase finds a grant record, weighted deficit round robin over
  non-assured and best-effort tiers, token buckets with a separate fixed
  credit, poll grants for idle queues.
- Placement on the receiver timeline with guard, preamble, delimiter and
  drift margin from four burst profiles, appends to fixed grants, splits at
  any word, bursts that span frame boundaries, and up to 512 grant records
  per map and channel.
- Map emission with a deadline, an abort record and a fallback map, and
  refunds of dropped grants.
- Word-exact receiver strobes, delimiter windows, residual tracking and EqD
  updates.
- Ranging in service: discovery and directed ranging windows of up to six
  frames, planned 16 frames ahead on the tables in force at each planned
  frame, deferred around fronthaul regions up to a maximum and then forced,
  kept as quiet slices of every frame they cover. Periodic occurrences under
  a slice are suspended and blocked at admission, and a directed ranging
  request is re-queued after a fallback or lost map. Assured queues whose
  service frames fall under a slice are served those words in advance and
  repaid after the window.
- Cooperative fronthaul admission: deadline conversion from time of day,
  bookings in periodic fronthaul regions within a 16-frame horizon, a credit
  mirror per fronthaul queue, and a verdict with its reason. Requests in
  flight when the blocked bits change are refused with `BLOCKING_CHANGED`.
- Shadow and active tables checked on commit and put in force together at
  frame `E`, the first frame that is neither planned nor open for booking,
  with the build before `E` taking its head items of `E` from the new tables.

The interface, registers and scheduling rules are specified in
`doc/interface.rst`. `doc/design.rst` describes the microarchitecture and
`doc/design_review.rst` lists the faults found in the plan and the tests that
cover them. Software uses `include/elw_regs.h`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, with `elw_single.f` and `elw_dual.f` file lists |
| `dv/tb/` | top-level testbench, behavioral models of the outside devices, reference model, cover points |
| `dv/unit/` | unit testbenches |
| `dv/tests/` | top-level tests, the test list and the known-issue list |
| `dv/formal/` | SymbiYosys proofs, property checkers bound into the simulations, planted faults of the proofs |
| `dv/gate/` | gate-level bench of the synthesized netlist |
| `dv/mutants/` | table of deliberate test bugs and the scripts that draw and run them |
| `dv/macro/` | behavioral models of the ASAP7 fake macros |
| `doc/` | specification and design documents |
| `include/` | register header |
| `syn/` | synthesis, timing and layout scripts, described in `syn/README.md` |

## Build and test

You need Verilator 5.052 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys and eqy. The test command is

```
bash .ci/run
```

It runs `make lint test coverage elab formal mutants`, and stops at the
first target that fails.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | every unit testbench and every top-level test in `dv/tests/tests.txt`, ending with a `N passed, N failed` line |
| `make coverage` | merges the line, branch and cover-point data of the runs of `make test`, and fails below 90% of the RTL's lines or branches or on a missed cover point |
| `make elab` | elaborates both builds in Yosys and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | the bounded SymbiYosys proofs of `dv/formal` at 8 queues and 16 grants |
| `make mutants` | runs every row of `dv/mutants/mutants.tsv` against its unit test |

A top-level test listed in `dv/tests/known.txt` is a known issue, reported
but not counted as a failure, and a cover point listed there with its reason
is reported as known. Each build has one top-level simulation,
`build/top_single` and `build/top_dual`, that holds every test as a method of
one testbench class. Every simulation is built with coverage on, so
`make coverage` reads the runs that `make test` made. `make top-test
TEST=<name> BUILD=<build>` runs one test.

Longer runs sit behind their own targets: `make assured`, `make cycles`,
`make coop` and `make proof` for the targets below, `make formal-faults` for
the planted faults of the proofs, and `make synth`, `make synth-unit
UNIT=<module>`, `make synth-check`, `make synth-reduced`, `make
reduced-test`, `make gate-reset`, `make gate-smoke` and `make pnr` for
synthesis, timing, layout and the gate-level checks on ASAP7.

## Results

Simulation figures were measured with Verilator 5.052 and synthesis figures
with Yosys and OpenSTA. The strobe, map, cycle and latency rows give the 50
top-level runs of `dv/tests/tests.txt` on this revision. The assured and
cooperative rows come from the simulations of this revision run with the
seeds and arguments of `make assured` and `make coop`, all 12 of which
passed. The synthesis rows come from the revision just before the last
change to the assured start pointer and the build limit, which touched one
line each in `elw_dba` and `elw_plc`. The unit cycle count of `elw_dba` is
from the revision before the quiet-window rework and was not rerun.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Strobes exact to the word | zero-word error | 159,285 expected strobe sets over the 50 top-level runs, 0 errors | `make test` |
| Bit-exact maps and collision-freedom | every map | every map equal to the reference model and no overlap on actual arrivals in all 50 top-level runs, including the five listed known issues, which fail on rate targets or test expectations | `make test` |
| Assured rate | assured rate within one burst overhead plus 8 bytes over any 8 frames | 1,300 windows of 8 frames per build over 64 frames, smallest margin 21 words above the limit, on both builds | `make assured` |
| DBA plus placement per frame | within 18,000 core cycles | at most 11,271 core cycles (single, frame 21) and 11,279 (dual, frame 21) from the frame start to the map header, measured on every frame with 1,024 queues and 511 grants per channel | `make test` (`cycles`) |
| Allocator worst case | within 18,000 core cycles | 11,492 cycles in the worst build of the unit bench | `make unit-dba` |
| Cooperative verdict latency | within 64 core cycles | at most 44 cycles over every top-level cooperative run, 44 in the unit bench | `make test`, `make unit-cts` |
| Fronthaul insertion | within 2,000 core cycles of arrival | at most 46 cycles at the top level, bounded by the verdict, which follows the insertion; 42 in the unit bench | `make test`, `make unit-cts` |
| Admitted fronthaul requests arrive by their deadline | every request, at 85% load with 30% fronthaul | 85% load with 31% fronthaul on both builds over 40 frames, 256 active ONUs: 2,713 admitted (single) and 5,519 (dual), 0 misses on actual arrivals, smallest slack 24 and 3 words | `make coop` (`coop_load`, seed 31) |
| Core clock, 575 MHz | no negative setup slack | worst -113.9 ps (single), -836.2 ps (dual), before placement | `make synth` |
| Word clock, 388.8 MHz | no negative setup slack | worst +181.9 ps (single), +155.4 ps (dual), before placement | `make synth` |
| Size | none given | 660,330 cells, 284 macros, 174,373 um2 (single); 1,108,739 cells, 446 macros, 276,398 um2 (dual) | `make synth` |
| Mutants | all 30 killed, at most two waived | 34 rows: 29 killed, 3 proved equivalent by eqy, 2 waived, 0 survivors | `make mutants` |

`make proof`, the 16 long random runs of `load` and `drift`, was not rerun on
this revision.

## Known issues

- The core clock misses 575 MHz before placement, by 113.9 ps in the single
  build and by 836.2 ps in the dual build (`make synth`). Every failing path
  ends at register file read enables behind one unbuffered net. In the
  single build all 24 failing endpoints are in the allocator state RAM of
  `elw_dba`. In the dual build 943 are in the booking store of `elw_cts`
  (-836.2 ps) and 175 in `elw_dba` (-165.5 ps). The commit and window work
  added logic in front of both. Two rounds of pipelining brought the core
  clock from -2,752 ps; a third would duplicate the read choice per channel.
  Layout, hold timing and the fast corner have not been run.
- The dual build has about 1.1 million cells, 428,000 of them in
  `elw_cts`, most of them flops of the region descriptors.
- The window planner plans frame T + 16 at the build of T with the tables
  and registers of that build, so the windows of `E` to `E + 15` after a
  commit follow the old tables. The architecture asks for the new bank from
  `E` on. A fronthaul occurrence that a commit adds under such a window is
  suspended and blocked at admission, so nothing collides, but the window
  was not deferred around it.
- An accepted commit that a tick without a build swaps before `E` keeps its
  `E` in the cooperative path. When the frame count then restarts below
  `E`, bookings of the frames before `E` are still resolved through the index
  map of the old tables. A commit swapped straight from its checks, as when
  you commit while building is disabled, is not affected. This was found by
  reading and has no test.
- The assured rate under quiet windows is met only when the window period
  divides 8 (1, 2, 4 or 8 frames). A queue whose maximum rate and burst size
  equal its assured rate still owes a frame's words after a fully quiet
  frame, and with other periods the 8-frame span that ends there misses the
  target, although the carry repays every word over the period.
  `WINDOW_CAPACITY` accepts periods of 5 to 7 and 9 or more, for example a
  97,200-word window every 5 frames, and this case was worked out by hand,
  not simulated.
- The carry adds a new shortfall to the words already carried, so a window
  every few frames keeps raising it towards its saturation at 65,535 words
  and the bucket cap loses its meaning while windows continue.
- The tests `ranging_queue` (dual) and `window_assured` (dual) drain the
  event FIFO only at their end and read 2 and 4 events dropped. They are
  listed in `dv/tests/known.txt` although their maps match the model.
- A timeline restart while a committed list of EqD updates is still being
  written stops the writes, and the rest of the list is lost. The
  specification does not say whether such a list still counts as pending.
  The `elw_rng` unit bench waits 200 cycles after a commit before it
  restarts, so this case is not tested.
- The reference model clears the marks of planned ranging requests only on a
  word-domain restart, not on a build that restarts the frame count after a
  tick without a build, as the specification asks. No test re-enables
  building with a planned request.
- Requests already in the admission pipeline when a `DRIFT_MARGIN` change
  or a plan inside the booking horizon lands are judged against the blocked
  bits from before it. Plans normally lie beyond the horizon, so only a
  margin change can do this.
- The window planner waits 512 cycles after each build start for the
  fronthaul stream of a commit swapped at that tick, which assumes the
  periodic copy-back starts at the swap.
- That the receiver control's eight slots suffice behind a six-frame window
  is argued, not proved. The unit bench used at most four.
- With 1,024 backlogged assured queues, the rotating assured start pointer
  serves each queue every 2 or 3 frames, so some 8-frame windows hold only 6
  or 7 frames of allowance. The assured-rate target is missed by up to 27
  words in the single build and 3 words in the dual build (`assured_all`,
  listed in `dv/tests/known.txt`). Maps match the reference model, so the
  scheduling rule itself needs to change.
- A map holds at most 511 grant records, not 512, because the slot budget
  keeps one slot per gap and the last gap is never split.
- Host EqD writes take effect at most 8 per frame and block each ONU for the
  frame its EqD moves, so bringing up 256 ONUs takes 32 frames.
- The cooperative verdict latency is checked only while the verdict port is
  ready. Under backpressure it is recorded but not checked.
- The receiver control's unit bench never delivers a record in the 12 words
  between the arming decision and its own late threshold, so the late
  boundary is not checked to the word.
- Formal proofs and coverage are not part of `make` yet. The collision and
  progress properties are written as single-expression assertions but were
  not run in SymbiYosys.
- Rows m06 and m08 left the mutant table because their lines were rewritten
  when the allocator and bucket pipelines were rebuilt, and row m23 when the
  retire step of the cooperative sequencer was rewritten. Row m38 was drawn
  in its place.
- Verilator inlines every top-level test task into the testbench's initial
  block. With every test in one simulation this block became one function
  of about 234,000 lines, which took Verilator 24 minutes and the C++
  compiler most of an hour at -O1. The tests are therefore split into three
  groups per build, and `dv/bin/build-top` compiles that one file at -O0,
  which makes the simulation about a quarter slower.
- `elw_top.sv` holds about 605 lines, all of them instance wiring, and is
  kept as one file.
