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
- Tiered allocation: fixed grants from a periodic table, assured service
  with fractional allowance, weighted deficit round robin over non-assured and
  best-effort tiers, token buckets with a separate fixed credit, poll grants
  for idle queues.
- Placement on the receiver timeline with guard, preamble, delimiter and
  drift margin from four burst profiles, appends to fixed grants, splits at
  any word, bursts that span frame boundaries.
- Map emission with a deadline, an abort record and a fallback map, and
  refunds of dropped grants.
- Word-exact receiver strobes, delimiter windows, residual tracking and EqD
  updates.
- Shadow and active tables swapped only at a frame boundary after checks.

The interface, registers and scheduling rules are specified in
`doc/interface.rst`. `doc/design.rst` describes the microarchitecture and
`doc/design_review.rst` lists the faults found in the plan and the tests that
cover them. Software uses `include/elw_regs.h`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, with `elw_single.f` and `elw_dual.f` file lists |
| `dv/tb/` | top-level testbench, behavioral models of the outside devices, reference model |
| `dv/unit/` | unit testbenches |
| `dv/tests/` | top-level test list |
| `doc/` | specification and design documents |
| `include/` | register header |
| `syn/` | synthesis and layout scripts |

## Build and test

You need Verilator 5.052, slang and Yosys with `read_slang`. The test command
is

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on both builds. `make test`
runs every unit testbench and every top-level test in `dv/tests/tests.txt` and
ends with a `N passed, N failed` line. `make elab` elaborates both builds in
Yosys and fails on a latch, a combinational loop, an undriven or a multiply
driven net.

## Results

Every figure below was measured in simulation with Verilator 5.052 on the
current RTL. Synthesis, timing and layout have not been run, so no clock
frequency is claimed.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Strobes exact to the word | zero-word error | 22,806 expected strobe sets over the ten top-level tests, 0 errors | `make test` |
| Collision-freedom and bit-exact maps | every map | every map equal to the reference model, no overlap on actual arrivals, in 16 runs of `load` and `drift` on both builds | `make proof` |
| Assured rate | assured rate within one burst overhead plus 8 bytes over any 8 frames | 1,300 windows of 8 frames, smallest margin 21 words above the limit | `make assured` |
| DBA plus placement per frame | within 18,000 core cycles | map emission starts at most 4,809 core cycles after the frame start, with 1,024 queues and 518-record maps | `make test` (`load`) |
| Allocator worst case | within 18,000 core cycles | 10,611 cycles at 8 rounds per tier, 11,467 right after a commit | `make unit-dba` |
| Cooperative verdict latency | within 64 core cycles | at most 33 cycles | `make unit-cts` |
| Mutants killed | all 30, at most two waived | 27 of 30 (25 killed, 1 equivalent, 1 waived) | `make mutants` |
| Admitted fronthaul requests arrive by their deadline | every request | not measured at the top level yet | none |

## Known issues

- Cooperative requests are admitted and booked in `elw_cts` and checked by
  its unit testbench, but no top-level test sends them yet, so the deadline
  target and the 2,000-cycle insertion target are not measured.
- Quiet windows are at most one frame long, so a discovery window cannot
  cover a delay spread above one frame (design review S4). Deferral of a
  window around fronthaul regions is not built.
- A periodic table commit applies from the next build, not from the first
  frame not yet open for booking. A fronthaul entry under a window planned
  earlier is dropped from the map and its booking counts as a miss (design
  review S5).
- `elw_cts` judges a quiet window against a fronthaul entry's payload, while
  placement uses its footprint with overhead. A booking can therefore be
  admitted in an occurrence that placement then drops as a miss.
- The `SERVICE_BURST` commit check does not compare the burst size with the
  longest fixed periodic entry of the queue, because the two tables sit in
  different units.
- The top-level directed tests for design review S1 (an idle ONU polled
  back into service), S2 (1,024 backlogged assured queues) and S6 (a fixed
  grant of 800 words every 8 frames) are not written. Unit tests cover their
  fixes.
- Formal proofs, coverage, synthesis and layout are not part of `make`
  yet. The collision and progress properties are written as
  single-expression assertions but were not run in SymbiYosys.
- The RAM wrappers have only their simulation view. The synthesis view that
  maps arrays above 4,096 bits onto the ASAP7 fake macros is not in the
  repository yet.
- `make mutants` runs the 30 deliberate test bugs of `dv/mutants/mutants.tsv`
  against their unit tests. The one run so far gave 25 killed, 1 proved
  equivalent, 1 waived and 3 survivors (m01 in the commit event frame, m06 in
  the bucket forwarding fraction, m31 a cooperative-path sweep that only a
  tighter cycle watchdog would catch). Placement has no rows yet. The target
  is not in CI, because of the survivors and because it took 31 minutes on a
  loaded machine.
- `elw_brx.sv` and `elw_cts_store.sv` hold slightly more than 600 lines of
  logic each.
