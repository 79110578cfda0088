Elwha-DBA design guide
======================

This guide describes how the block is built inside. What it does at its ports
and registers is in the interface specification, which you should read first.

Time and the frame schedule
---------------------------

Everything the block decides lies on one time axis, the receiver timeline of
the word domain. The time base in the word domain counts words and frames and
keeps the time of day. Its frame start crosses to the core as a frame tick
carrying the frame number, and the register block turns each tick into a
commit swap (when a commit is armed) and a build start for frame ``T = R + L``.

A build runs on every channel at once and finishes within about 13,000 core
cycles of the 71,875 in a frame.

=====  =====================  ============================================  ==================
Step   Unit                   Work                                          Core cycles
=====  =====================  ============================================  ==================
1      ``elw_rng``            windows of T and T + 1, EqD updates of T      a few
2      ``elw_plc``            reserved list, gaps, budget, fixed preload    about 300
3      ``elw_dba``            refill and assured pass                       1,024
4      ``elw_dba``            non-assured and best-effort rounds            up to 8,192
5      ``elw_dba``            final sweep                                   1,024
6      ``elw_plc``            appends, gap filling, merge                   up to about 1,800
7      ``elw_map``            seal, placeholder lookup, emission            map length
8      ``elw_map``            replay after commit                           map length
=====  =====================  ============================================  ==================

Units
-----

=============  ======  =================================================================
Unit           Domain  Job
=============  ======  =================================================================
``elw_regs``   core    AXI4-Lite slave, registers, small shadowed tables, commit and frame
                       sequencers
``elw_tod``    word    word and frame counters, time of day, PPS, snapshots to the core
``elw_rpt``    core    report and arrival-record ingest, per-queue occupancy and in-flight
                       words
``elw_sla``    core    service table banks, commit checks, token buckets
``elw_dba``    core    refill and assured pass, deficit round robin rounds, final sweep
``elw_cts``    core    cooperative request admission and booking store
``elw_plc``    core    periodic table, reserved list, appends, gap filling, merge
``elw_rng``    core    EqD table, residual filter, quiet window planning
``elw_map``    core    map buffers, emitter, deadline and fallback, replay
``elw_brx``    word    expected-arrival table, strobes, delimiter windows, residuals
``elw_evt``    core    byte and miss counters, event FIFO, interrupts
=============  ======  =================================================================

``elw_plc``, ``elw_rng``, ``elw_map`` and ``elw_brx`` are instantiated once per
channel. The allocator serves all channels in one pass, keeping a capacity,
a slot count and an ONU bitmap per channel.

The register block, placement and ranging units are split into these
modules, each in a file of its own name.

=========================  ==============================================================
Module                     Work
=========================  ==============================================================
``elw_regs_pkg``           register offsets, reset configuration, access targets
``elw_regs_axi``           AXI4-Lite slave, one read and one write at a time
``elw_regs_decode``        address decode into registers, small tables and the table bus
``elw_regs_config``        register storage, refusals, active configuration, reads
``elw_regs_tables``        shadow and active ONU and profile tables
``elw_regs_bus``           table bus requests and the 4,096-cycle timeout
``elw_regs_seq``           commit and frame sequencer
``elw_plc_steps``          step order of a build, costs per profile, carried tail
``elw_plc_table``          periodic table banks, copy-back and walks
``elw_plc_check``          periodic commit checks and the fixed entry lengths
``elw_plc_lengths``        fixed entry lengths of every channel to the service check
``elw_plc_reserve``        reserved list, fixed preload and budget
``elw_plc_gaps``           gaps between reserved footprints
``elw_plc_sweep``          final sweep buffer and ONU totals
``elw_plc_appends``        appends to fixed grants
``elw_plc_cursor``         gap filling
``elw_plc_merge``          merge into the map buffer
``elw_rng_filter``         residual filter per ONU
``elw_rng_updates``        filter and host update queues, oldest first
``elw_rng_queue``          one update queue in RAM
``elw_rng_window``         quiet window planning
=========================  ==============================================================

Between units, every transfer that may wait uses a valid and ready pair.
Transfers that always complete in a fixed number of cycles (demand reads,
bucket operations, fronthaul debits) use a request pulse and a response a
fixed latency later, named ``RPT_LATENCY``, ``SLA_LATENCY`` and ``FH_LATENCY``
in the package. Streams that must mark their end (the final sweep, the build stream and the
EqD stream) close with a terminator beat, so a frame with nothing to send
still completes its handshake. The fixed preload ends with the budget pulse.

Host access to tables goes through one table bus from the register block.
The owning unit acknowledges each request with a one-cycle pulse, and may
delay it, for example while a copy-back runs. The register block answers
``SLVERR`` if no acknowledgement arrives within 4,096 cycles.

Commit checks
-------------

A write of ``COMMIT`` makes the register block send one start pulse to every
table checker and wait until each reports done. The service checker in
``elw_sla`` sweeps the 1,024 shadow service entries in queue order. The
periodic checker of each channel in ``elw_plc`` walks its 128 shadow entries
once for the order and window checks, then compares every pair of used
entries for overlaps, then checks the carried tail.

The first half of ``SERVICE_BURST`` needs both tables. During its walk, each
periodic checker queues the queue and length of every fixed entry in a
four-entry FIFO, and ``elw_plc_lengths`` hands these lengths to the service
checker, channel 0 first. The service checker gives each length a read of
its shadow bank ahead of its sweep, fails the check when the entry read is
valid and its burst size is shorter than the length, and reports done only
when every channel's stream has ended. The walk issues a read only while the
FIFO has room for every read in flight, so a service checker that is still
copying its banks stalls the walk and loses nothing.

In the placement unit test a full periodic table takes 16,680 core cycles to
check, most of them in the pair comparisons (``make unit-plc``). The service
checker needs 1,024 cycles plus one per fixed entry, so it does not lengthen
a commit.

Memories
--------

Every RAM sits behind ``elw_ram_1rw`` or ``elw_ram_1r1w``. Read data appears
one cycle after the request and holds until the next read. A two-port read of
the word written in the same cycle returns the old word, so every
read-modify-write pipeline forwards its own pending writes.

=================================  ==========  =========  ======
Storage                            Entries     Kind       Unit
=================================  ==========  =========  ======
service table, two banks           1,024       1RW        sla
token buckets                      1,024       1R1W       sla
queue state                        1,024       1R1W       rpt
allocator queue state              1,024       1R1W       dba
deficits                           1,024       1R1W       dba
last grant frames                  1,024       1R1W       dba
fixed words of the build           1,024       1R1W       dba
refund accumulator                 1,024       1R1W       dba
periodic table, two banks          128         1RW        plc
reserved list                      130         1R1W       plc
gap list                           131         1R1W       plc
ONU totals                         256         1R1W       plc
sweep buffer, two copies           512         1R1W       plc
EqD table                          256         1R1W       rng
residual filters                   256         1R1W       rng
update queues, two                 256         1R1W       rng
window plans                       32          1R1W       rng
map buffers, two                   1,024       1RW        map
expected-arrival table             5,120       1R1W       brx
queue counters                     1,024       1R1W       evt
ONU counters                       256         1R1W       evt
event FIFO                         64          1R1W       evt
=================================  ==========  =========  ======

Clock-domain crossings
----------------------

===========================  ===========  ============================================
Crossing                     Direction    Mechanism
===========================  ===========  ============================================
frame tick and frame number  word, core   bundle handshake
time snapshot                word, core   bundle handshake, newest snapshot follows
step pending, word up        word, core   two-flop synchronizer of a level
expected arrivals            core, word   asynchronous FIFO per channel
receiver results             word, core   asynchronous FIFO per channel
core up                      core, word   two-flop synchronizer of the core reset
===========================  ===========  ============================================

The asynchronous FIFO uses Gray-coded pointers. Each side sees the other
side's reset through a synchronizer and empties itself while either side is
in reset, so a reset of one domain alone never leaves a stale or duplicated
record behind. The bundle and toggle synchronizers flush the same way, and a
transfer in flight at a reset is dropped. The time base holds a frame tick
that falls in a core reset and delivers it afterwards.

Receiver results carry these fields.

==================  =================  ==============================  =========
Kind                Frame              Word                            Residual
==================  =================  ==============================  =========
match               map frame          start word plus residual        measured,
                                                                       saturated
missing             map frame          start word plus residual used   0
unexpected          pulse frame        pulse word                      0
ranging             map frame          pulse word less window start    0
silent window       map frame          window start                    0
==================  =================  ==============================  =========

Resets
------

Both resets are asserted asynchronously and released through
``elw_reset_sync``. Every control register is reset. RAM contents are not,
so each unit that keeps per-queue state clears its RAMs with a sweep after
reset and holds its input ports not ready until the sweep is done.
