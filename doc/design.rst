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
fixed latency later, named ``RPT_LATENCY``, ``SLA_LATENCY`` and ``FH_LATENCY``
in the package. Streams that must mark their end (the final sweep, the build stream and the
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

Cooperative path
----------------

``elw_cts`` admits a request in a fixed pipeline and books it with one read
and one write of its booking store. The stages and their core cycles are
listed below. The request port stops accepting while 16 requests are in
flight, which is the depth of the verdict buffer, so a verdict never waits
for room and the store never stalls on the verdict port.

=====================  =======================  ======  ===========================================
Stage                  Module                   Cycles  Work
=====================  =======================  ======  ===========================================
ingest                 ``elw_cts_ingest``       1       two-beat framing and field checks
conversion             ``elw_cts_convert``      24      deadline to frame and word, request words
waiting                ``elw_cts_store``        1 or    one request held for the store, the slot
                                                more    of its queue found
issue                  ``elw_cts_store``        1       row read, distances of the deadline, seal
                                                        and lanes from the receiver frame
compare                ``elw_cts_compare``      1       limits, every occurrence against the
                                                        request
decide                 ``elw_cts_decide``       1       latest open occurrence, row write
verdict                ``elw_cts_store``        1       verdict record into the verdict buffer
=====================  =======================  ======  ===========================================

The unit testbench measures at most 44 cycles from the last request beat to
the verdict and at most 42 cycles from the last beat to the booking write
(``make unit-cts``). The verdict's worst case comes from a burst of 24
requests sent while a seal sweep and its lookups share the store.

The booking store keeps one ``elw_ram_1r1w`` per channel and region slot,
each with one row per fronthaul queue slot. A row holds 16 lanes of 16-bit
booked words, one lane per frame of the booking horizon, indexed by the low
four frame bits. A read of one queue slot therefore returns every occurrence
of the queue within the horizon on every channel. Requests, placeholder
lookups and sweeps share the read port, one read every other cycle, so the
read data holds until the write that follows it. While lookups or sweeps
wait, requests take two of every three reads. A read in the cycle of a
write returns the old row, and the compare and decide stages apply the
previous cycle's write to it from a one-entry write log.

The compare stage holds the adders on the region descriptors rather than on
the row read. It forms, per region, the booked words that still leave room
(length less the request's words) and the booked words that still end by
each of the request's four deadline limits (limit less offset), and then
compares each lane with these. It also orders the occurrences of one frame
by offset and splits the credit check into the mirror less the outstanding
words and the words the request needs. The decide stage therefore only
picks the latest frame with an open occurrence, the latest offset within it
from the precomputed order, and adds the request's words to the chosen
lane. A seal in the issue, compare or decide cycle of a request on the
chosen channel suppresses the write and sends the request round once more.

A placeholder lookup is checked one cycle before it may issue. The check
finds the lookup's region from its periodic entry index and tests that its
frame lies in the lanes held, and it is taken again every cycle. In the
first cycle after the lanes move to other frames the check still shows the
old lanes, so no lookup issues or is answered in that cycle. A lookup that
fails the check is answered with zero words without a read.

A commit rebuilds the match and region tables while the store is drained.
The sequencer closes the request port, waits until no request is in flight,
and lets the region unit read the captured fronthaul entries twice. The
match pass keeps every region whose placement fields are unchanged. Retire
sweeps then drop the bookings of the regions that were not kept, counting
each as a deadline miss, and the install pass places the new regions. The
install pass reads one entry every other cycle, so that the slot search of an
entry sees the slot and region taken by the entry before it. Every slot
search compares the queue with all 64 slots. A queue holds at most one slot,
so the hits are one-hot and the slot number is an OR of the hit indices.

Seal sweeps run while requests continue. After a seal, a sweep reads every
slot of the channel, adds the sealed frame's words for the credit unit and
clears the lanes of the frames before the sealed one. A seal that skips a
frame needs an exclusive sweep, because it drops the bookings of the skipped
frame as misses.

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
