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

No figure is claimed yet.
