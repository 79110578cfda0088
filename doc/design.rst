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

Between units, every transfer that may wait uses a valid and ready pair.
Transfers that always complete in a fixed number of cycles (demand reads,
bucket operations, fronthaul debits) use a request pulse and a response a
fixed latency later, named ``RPT_LATENCY`` (4 cycles), ``SLA_LATENCY`` (5) and
``FH_LATENCY`` (2) in the package. Streams that must mark their end (the final sweep, the build stream and the
EqD stream) close with a terminator beat, so a frame with nothing to send
still completes its handshake. The fixed preload ends with the budget pulse.

Host access to tables goes through one table bus from the register block.
The owning unit acknowledges each request with a one-cycle pulse, and may
delay it, for example while a copy-back runs. The register block answers
``SLVERR`` if no acknowledgement arrives within 4,096 cycles.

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

The per-queue read-modify-write pipelines of the table below register the read
data before they use it, make their one update in the next stage and write the
RAM from a register in the stage after that, so no path runs from their RAM
output through logic into their RAM input. A read therefore misses the writes
of the operations just ahead of it. Their results stay in registers and are
forwarded, newest first. The queue match is decided one stage early, so the
forwarding multiplexer has registered selects.

=====================  ======  ===============  ================
Storage                Unit    Read to write    Writes forwarded
=====================  ======  ===============  ================
token buckets          sla     4 cycles         3
queue state            rpt     3 cycles         3
fixed words, refunds   dba     3 cycles         3
queue counters         evt     4 cycles         4
=====================  ======  ===============  ================

Report ingest and the queue counters register each operation before it
addresses their RAM, because the operation is chosen late, from the framer
port or by an arbiter, and the address fans out to every tile of the RAM.

Two bucket requests for one queue must be at least two cycles apart, which
the allocator meets because every pass visits each queue once. A commit swap
waits until the bucket requests in flight have written, because the copy
sweep then takes the bucket write port.

Allocator pipeline
------------------

The refill front end requests the bucket refill as it issues a queue and
places its other reads so that each answer is registered before it is used.
The last grant frame is read ``SLA_LATENCY - 4`` stages after the issue, the
fixed words ``SLA_LATENCY - 3`` stages after it and the demand
``SLA_LATENCY - 1 - RPT_LATENCY`` stages after it, so the demand arrives one
stage before the bucket response. The deficit quantum, ``weight * QUANTUM``,
is formed as two 8 by 8 bit products that are added in the following stage.

The round scanner and the final sweep register the queue they read, because
that queue addresses the state, deficit, fixed-word and refund RAMs. The rounds
register both reads and then compute the demand and credit limit and the new
deficit side by side. The final sweep registers the state, fixed-word and
refund reads before they fan out to the placement FIFOs and the debit adders.

The capacity and slot recurrences of the grant unit are one subtract and a
select per cycle. Capacity is held in 18 bits, the width of the largest gap
total that placement can offer.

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
