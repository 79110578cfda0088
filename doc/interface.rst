Elwha-DBA interface specification
=================================

Elwha-DBA is the upstream burst scheduler of a 25G-class TDM PON OLT. It
builds one upstream bandwidth map per 125 us frame and channel, hands it to the
downstream framer a configurable number of frames ahead, and drives the
burst-mode receiver when the bursts of that map come back. This document gives
everything that can be seen at the ports and registers. You can write a
testbench and a reference model from it without reading the RTL.

The shared types, widths and record layouts named here are defined in
``rtl/elw_pkg.sv``. Bit fields of a record are listed from the most significant
bit down, exactly as the packed structs declare them.

Builds
------

=========  ================  ===================================================
Build      ``NUM_CHANNELS``  Content
=========  ================  ===================================================
single     1                 one upstream channel
dual       2                 two upstream wavelengths with bonded accounting
=========  ================  ===================================================

Sizes
-----

==========================  ========  =========================================
Name                        Value     Meaning
==========================  ========  =========================================
``NUM_QUEUES``              1,024     allocation queues
``NUM_ONUS``                256       ONUs
``MAX_GRANTS``              512       grant records per map and channel
``WORDS_PER_FRAME``         48,600    64-bit words per 125 us frame
``CORE_CYCLES_PER_FRAME``   71,875    core cycles per frame at 575 MHz
``PERIODIC_ENTRIES``        128       periodic table entries per channel
``NUM_PROFILES``            4         burst profiles
``MAX_EQD_PER_FRAME``       8         EqD update records per map
``MAX_SPAN``                8,192     furthest a burst may run into the next frame
``BOOKING_HORIZON``         16        frames ahead open for booking
``FH_QUEUES``               64        queues that can have fronthaul entries
``FH_REGIONS_PER_QUEUE``    4         fronthaul entries of one queue per channel
``EQD_QUEUE_DEPTH``         256       host EqD writes queued per channel
==========================  ========  =========================================

Clocks and resets
-----------------

===============  ===========  ===================================================
Clock            Frequency    Logic
===============  ===========  ===================================================
``clk_core_i``   575 MHz      AXI4-Lite, every AXI4-Stream port, tables, allocator
``clk_word_i``   388.8 MHz    time base, burst-receiver control, PHY pins, PPS
===============  ===========  ===================================================

The block is specified at these two frequencies only.

Each domain has its own active-low asynchronous reset, ``rst_core_ni`` and
``rst_word_ni``. Both are released synchronously inside the block, two cycles
of their own clock after the pin rises. While the logic behind a port is in
reset, the port accepts no transfer (every ``tready`` and ``awready``,
``wready`` and ``arready`` is low), every ``tvalid`` is low and every PHY strobe
is low.

================  ==============================================  =========================================================
Event             Word domain                                     Core domain
================  ==============================================  =========================================================
core reset alone  The time base keeps running. The receiver       All state and tables return to their reset values. Building
                  control finishes the records already in its     restarts once the host has configured, committed and
                  table and then stays idle.                      enabled the block again.
word reset alone  Time of day is invalid until loaded. The frame  The core sees the reset through a synchronized status bit
                  and word counters restart at zero. The          (``STATUS.word_up``). When the word domain comes back, the
                  expected-arrival table is emptied.              core starts a new timeline. The build in progress is
                                                                  dropped at once in every unit (allocator, placement, map
                                                                  emitter, equalization), and nothing of it is written
                                                                  afterwards, neither a bucket debit, words in flight, a
                                                                  last grant frame, a placement record nor a map. Every
                                                                  frame-stamped state is cleared (stored reports, report
                                                                  frames, last grant frames, in-flight words, pending EqD
                                                                  updates, bookings, the seal pointer and maps in
                                                                  progress), and the allocator's run-time state returns to
                                                                  fixed values (see Allocation). Each booked occurrence
                                                                  raises one ``EVT_DEADLINE_MISS``. Cooperative requests
                                                                  are rejected with ``REASON_TIME_INVALID`` until a valid
                                                                  time snapshot arrives.
================  ==============================================  =========================================================

The core restarts the timeline and raises ``EVT_TIMELINE_RESTART`` whenever
``rst_word_ni`` rises at least three core cycles after the core reset was
released, at power-up too. A core that leaves reset while the word domain is up
goes on with the running timeline and raises no event.

A record in flight in a clock-crossing FIFO or synchronizer when either domain
is reset is dropped whole, unless it arrives shortly after the reset pin falls.
A frame tick, time snapshot or receiver result that the word domain sent
before a word reset can still reach the core in the first four core cycles
after ``rst_word_ni`` falls. An expected arrival sent before a core reset can
still reach the receiver control in the first three word cycles after
``rst_core_ni`` falls. The running domain sees the other domain's reset only at
its own clock edges. After a reset of either domain, the crossings pass records
again within 40 cycles of the slower clock after the later release.

While the word domain is in reset, including the two cycles of its internal
release, ``word_count_o`` and ``word_frame_o`` show word 0 of frame 0. They
still show it in the first cycle after the release and count from there.
No output shows a frame start while its domain is in reset or leaving it.
``frame_start_o`` is low in every cycle of a word reset and in the two release
cycles, and it is first high in the first cycle after the release, which is
word 0 of frame 0. In the same cycles every PHY strobe is low, and the word
domain sends nothing to the core, neither a time snapshot, a frame tick nor a
receiver result.

Ports
-----

All ports of one AXI4-Stream interface follow the AXI4-Stream rules. A beat is
transferred in a cycle where ``tvalid`` and ``tready`` are both high, and once
``tvalid`` is high the beat holds until it is transferred.

============================  =====  ===========  ======  =============================================
Port                          Dir    Width        Clock   Use
============================  =====  ===========  ======  =============================================
``clk_core_i``                in     1                    core clock
``rst_core_ni``               in     1            async   core reset, active low
``clk_word_i``                in     1                    word clock
``rst_word_ni``               in     1            async   word reset, active low
``s_axil_*``                  both   32 data      core    AXI4-Lite slave, 16-bit address
``s_report_t*_i[c]``          in     64 per ch.   core    framer records of channel c
``s_report_tready_o[c]``      out    1 per ch.    core
``s_coop_t*``                 both   64           core    cooperative requests from the DU
``m_verdict_t*``              both   64           core    verdicts to the DU
``m_grant_t*[c]``             both   64 per ch.   core    map records of channel c to the framer
``phy_rx_reset_o[c]``         out    1 per ch.    word    receiver reset strobe
``phy_agc_reset_o[c]``        out    1 per ch.    word    AGC reset strobe
``phy_cdr_lock_o[c]``         out    1 per ch.    word    CDR lock strobe
``phy_delimiter_i[c]``        in     1 per ch.    word    delimiter found pulse
``pps_i``                     in     1            async   pulse per second
``tod_load_valid_i``          in     1            word    load request
``tod_load_seconds_i``        in     48           word    seconds to load
``tod_load_nanoseconds_i``    in     30           word    nanoseconds to load
``tod_step_valid_i``          in     1            word    step request
``tod_step_ns_i``             in     32 signed    word    step offset in ns
``tod_slew_valid_i``          in     1            word    slew request
``tod_slew_ns_i``             in     32 signed    word    slew offset in ns
``tod_trim_valid_i``          in     1            word    rate trim request
``tod_trim_i``                in     32 signed    word    rate trim, 2^-32 ns per word
``frame_start_o``             out    1            word    high in word 0 of every frame
``word_frame_o``              out    32           word    receiver frame number
``word_count_o``              out    16           word    word within the frame, 0 to 48,599
``irq_o``                     out    1            core    interrupt, level, active high
============================  =====  ===========  ======  =============================================

The AXI4-Stream ports carry only ``tvalid``, ``tready``, ``tdata`` and
``tlast``. The report port ignores ``tlast``.

Receiver timeline
-----------------

Word ``w`` of receiver frame ``F`` is the word clock cycle in which
``word_frame_o`` equals ``F`` and ``word_count_o`` equals ``w``. Every burst
position in this document is on this timeline. A burst granted at start word
``S`` in the map of frame ``T`` is expected to deliver its first payload word
at word ``S`` of frame ``T``. A start word of 48,600 or more lies in frame
``T + 1`` at word ``S - 48600``.

A burst at the receiver occupies its footprint, which is, in order, the drift
margin, the guard, the preamble and the delimiter of its profile, the payload
of all its grant records, and the drift margin again. The overhead of a burst
of profile ``p`` is ``2 * DRIFT_MARGIN + guard[p] + preamble[p] +
delimiter[p]`` words. The footprint of a burst whose first grant starts at
``S`` and whose payload is ``P`` words covers words ``S - pre`` to ``S + P +
DRIFT_MARGIN - 1``, where ``pre = DRIFT_MARGIN + guard + preamble + delimiter``.

Records
-------

Occupancy report (``report_rec_t``)
  ``kind`` (1 bit, 0), ``queue`` (10), ``frame`` (16), ``reserved`` (5, must be
  zero), ``backlog_bytes`` (32). The backlog of the queue in bytes after the
  burst that carried the report, which arrived in receiver frame ``frame``
  (the low 16 bits of the frame number).

Burst-arrival record (``arrival_rec_t``)
  ``kind`` (1 bit, 1), ``queue`` (10), ``frame`` (16), ``status`` (2),
  ``granted_words`` (16), ``received_bytes`` (19). One record per grant record
  of a committed map, sent by the upstream framer once the grant's time has
  passed. Status is 0 received, 1 missing, 2 runt. Status 3 is malformed.

Cooperative request, beat 0 (``coop_req0_t``, ``tlast`` low)
  ``tag`` (16), ``queue`` (10), ``reserved`` (6, must be zero), ``bytes`` (32,
  not zero).

Cooperative request, beat 1 (``coop_req1_t``, ``tlast`` high)
  ``seconds`` (low 32 bits of the deadline's seconds), ``reserved`` (2, must
  be zero), ``nanoseconds`` (30, below 1,000,000,000).

Verdict (``verdict_rec_t``, ``tlast`` high)
  ``tag`` (16), ``queue`` (10), ``admit`` (1), ``reason`` (4), ``channel`` (1),
  ``frame`` (16), ``start_word`` (16). For an admitted request, ``channel``
  and ``frame`` give the booked occurrence, and ``start_word`` is the first
  word of the request's own words in it (see Cooperative requests). For a
  rejection they are zero.

Map header (``map_header_t``)
  ``rec_type`` (4, 1), ``kind`` (2, 0 normal, 1 fallback), ``reserved`` (15),
  ``count`` (11, records after the header), ``frame`` (32).

Grant (``map_grant_t``)
  ``rec_type`` (4, 2), ``queue`` (10), ``onu`` (8), ``start_word`` (16),
  ``length`` (16, payload words), ``profile`` (2), ``flags`` (5: ``fixed``,
  ``fronthaul``, ``ranging``, ``discovery``, ``first``), ``length_high`` (3).
  ``length_high`` holds bits [18:16] of a quiet window's length and is zero in
  every other grant record.

EqD update (``map_eqd_t``)
  ``rec_type`` (4, 3), ``onu`` (8), ``eqd`` (18, words), ``reserved`` (2),
  ``effective_frame`` (32). The ONU applies the new EqD to every burst of
  ``effective_frame`` and later.

Abort (``map_abort_t``, ``tlast`` high)
  ``rec_type`` (4, 4), ``reserved`` (28), ``frame`` (32). The framer discards
  every record of that frame it holds, even a complete map.

A map is the header, then its EqD update records, then its grant records in
ascending start word, with ``tlast`` on the last record. Grants of one burst
follow each other with no gap, and only the first carries the ``first`` flag.
A quiet window is sent as one grant record in the map of the frame in which
it opens, with the ``ranging`` flag and, for a discovery window, the
``discovery`` flag. Its ``start_word`` is the window's first word in that
frame and its length (``length_high`` and ``length``) is the whole window,
which may run through up to five further frames. Its ``onu`` is the ranged
ONU, or 0 for discovery, and its ``queue`` is 0. The frames after the first
carry no record of the window.

Time base
---------

The time base counts word and frame and keeps the time of day as 48-bit
seconds, 30-bit nanoseconds and a 32-bit fraction of a nanosecond. Let
``T(n)`` be the time of day in word clock cycle ``n``. Normally
``T(n+1) = T(n) + 2 ns + (0x926FABB8 + trim) * 2^-32 ns + slew(n)``, and the
nanoseconds carry into seconds at 1,000,000,000. ``trim`` is the last value
given with ``tod_trim_valid_i`` (0 after word reset), used from the cycle after
it is given.

=====================  ===========================================================
Request in cycle n     Effect
=====================  ===========================================================
``tod_load_valid_i``   The value is held as a pending load. In the cycle ``m`` in
                       which the synchronized PPS edge is seen, ``T(m+1)`` is the
                       loaded seconds and nanoseconds with a zero fraction, and
                       time of day becomes valid.
``tod_step_valid_i``   ``T(n+1)`` gets ``tod_step_ns_i`` added, on top of the
                       normal increment. The step count increments.
``tod_slew_valid_i``   The remaining slew becomes ``tod_slew_ns_i * 2^32``
                       fraction units. In each later cycle, ``slew(n)`` is the
                       remaining slew limited to ``SLEW_STEP_FRAC`` (0x00400000
                       units, about 0.98 ps per word) in magnitude, and it is
                       subtracted from the remaining slew.
``tod_trim_valid_i``   The trim takes the new value.
=====================  ===========================================================

A load at a PPS edge overrides a step or slew increment in the same cycle,
but the step still counts and the remaining slew still counts down. A load
requested in the cycle of a PPS edge waits for the next edge. After a word
reset the time of day counts from zero and is invalid.
``pps_i`` passes through a two-flop synchronizer. Its rising edge is seen in the
second word clock cycle after the first cycle in which the pin is sampled
high. In that cycle the PPS capture takes ``T(m)`` and the PPS count
increments.

A time snapshot (``snapshot_t``) is latched in word 0 of every frame, and in
the cycle after every applied load, step or slew request. It carries the
frame, word, time of day, valid bit, step count, trim and the last PPS
capture, and crosses to the core through a handshake that holds it stable
until taken, so the core never sees a torn time. A PPS edge seen in word 0
shows in the next snapshot, not in the one latched in that word. When a
snapshot is latched while an older one is still crossing, the newer one
follows it.

Expected arrivals and strobes
-----------------------------

After a map is committed, the receiver control holds one expected arrival per
burst. The expected arrival word of a burst is its start word plus the ONU's
tracked residual.

==============  ================================================================
Output          Rule
==============  ================================================================
rx reset        High in exactly one word, ``rx_reset_offset[p]`` words before
                the expected arrival.
AGC reset       High in exactly one word, ``agc_reset_offset[p]`` words before
                the expected arrival.
CDR lock        High in exactly one word, ``cdr_lock_offset[p]`` words before
                the expected arrival.
==============  ================================================================

The residual used for a burst is its ONU's tracked residual in the word
before the burst's earliest strobe word. A match changes the tracked residual
three words after its pulse.

The PHY raises ``phy_delimiter_i`` for one word in the word that carries the
first payload word of a burst. A pulse within two words of an expected
arrival matches that burst. The residual of the match is the pulse word less
the start word, and it becomes the ONU's tracked residual from then on. An
expected arrival without a pulse in its window counts a missing burst. A
pulse outside every window counts an unexpected delimiter. A pulse that lies
in several windows goes to the oldest open one, and a matched burst takes no
further pulse. A quiet window stays open from its start word to its end,
across frame boundaries. Every pulse inside it gives a ranging measurement
with the pulse word less the window start (up to 19 bits), and a quiet window
without one reports silence. When an EqD update record is
committed for an ONU, its tracked residual is zero for every burst of the map
of the effective frame and later maps, and matches of bursts of earlier maps
no longer change it. A burst always belongs to the map of its grant, even when
its start word lies in the next frame.

The receiver control learns of a committed EqD update from the replay, on the
far side of the clock crossing. A match of a burst of an earlier map whose
pulse comes in the word in which the map's ``tlast`` beat is accepted, or in
the 63 words after it, may or may not change the tracked residual, so you must
accept either outcome. A later match of such a burst leaves it unchanged.

Strobes of a quiet window are not driven. The receiver may drop a record
whose first strobe word has passed by the time it is read, and counts it as
late.

Registers
---------

The AXI4-Lite slave decodes a 16-bit byte address. Every access is one 32-bit
word. A write with ``wstrb`` other than ``0xF``, a write to a read-only
location and a refused write return ``SLVERR`` and change nothing. An access
to an unmapped address, or to a channel 1 table in the single build, returns
``DECERR``. ``awprot`` and ``arprot`` are ignored. The slave accepts one read
and one write at a time, and a write and a read presented together are both
served, the write first.

=======  ====================  =====  ==========  ================================================
Offset   Name                  Type   Reset       Fields
=======  ====================  =====  ==========  ================================================
0x0000   ``ID``                RO     0x454C5744  block identifier
0x0004   ``BUILD``             RO     —           [1:0] channels, [15:8] version 1
0x0008   ``CONTROL``           RW     0           [0] enable
0x000C   ``STATUS``            RO     —           [0] enabled, [1] word_up, [2] time_valid,
                                                  [3] commit_pending, [4] lead_refused (sticky,
                                                  cleared by reading STATUS)
0x0010   ``MAP_LEAD``          RW     4           [3:0] map lead ``L`` in frames, 2 to 8
0x0014   ``MAP_DEADLINE``      RW     60000       [16:0] core cycles after the build start,
                                                  1,000 to 70,000
0x0018   ``DRIFT_MARGIN``      RW     1           [2:0] words on each side of a burst, 1 to 7
0x001C   ``QUANTUM``           RW     64          [15:0] round robin quantum in words
0x0020   ``ROUND_LIMIT``       RW     4           [3:0] rounds per tier, 1 to 8
0x0024   ``AGE_LIMIT``         RW     0           [7:0] frames before a backlog ages to zero,
                                                  0 disables ageing
0x0028   ``FILTER_COUNT``      RW     4           [3:0] equal residuals before an EqD update, 1 to 15
0x002C   ``FRONTHAUL_MARGIN``  RW     0           [15:0] words taken off every converted deadline
0x0030   ``REPORT_POLL``       RW     0           [7:0] poll interval in frames (0 off),
                                                  [31:16] poll grant words. Shadowed.
0x0034   ``DISCOVERY``         RW     0           [0] enable, [15:8] period in frames,
                                                  [18:16] maximum deferral. Shadowed.
0x0038   ``DISCOVERY_WINDOW``  RW     0           [15:0] offset word of a discovery window,
                                                  0 to 48,599. Shadowed.
0x003C   ``RANGING``           WO     —           [7:0] ONU, [8] channel. Requests one directed
                                                  ranging window.
0x0040   ``COMMIT``            WO     —           [0] write 1 to request a commit
0x0044   ``COMMIT_STATUS``     RO     0           [3:0] ``commit_status_e`` of the last request
0x0048   ``FRAME``             RO     0           receiver frame as seen by the core
0x004C   ``NEXT_FRAME``        RO     0           next frame to build
0x0050   ``IRQ_STATUS``        RW1C   0           [7:0] interrupt causes
0x0054   ``IRQ_MASK``          RW     0           [7:0] 1 enables a cause onto ``irq_o``
0x0058   ``EVENT_LO``          RO     —           reading pops the event FIFO head: [31] valid,
                                                  [23:16] type, [15:0] identifier
0x005C   ``EVENT_HI``          RO     —           [15:0] frame of the event last popped
0x0060   ``EVENT_STATUS``      RO     0           [15:0] FIFO level, [31:16] events dropped
0x0064   ``DISCOVERY_LENGTH``  RW     0           [18:0] discovery window length in words,
                                                  0 to 291,600. Shadowed.
0x0068   ``RANGING_WINDOW``    RW     0           [15:0] offset word of a directed ranging
                                                  window, 0 to 48,599, [31:16] its length
                                                  in words. Shadowed.
0x006C   ``EVENT_DATA``        RO     0           [19:0] data of the event last popped
0x0070   ``TOD_SECONDS_LO``    RO     —           reading latches the latest snapshot, seconds [31:0]
0x0074   ``TOD_SECONDS_HI``    RO     —           latched seconds [47:32]
0x0078   ``TOD_NANOSECONDS``   RO     —           latched nanoseconds, [31] valid
0x007C   ``TOD_FRAME``         RO     —           latched frame
0x0080   ``PPS_SECONDS_LO``    RO     —           reading latches the last PPS capture, seconds [31:0]
0x0084   ``PPS_SECONDS_HI``    RO     —           latched seconds [47:32]
0x0088   ``PPS_NANOSECONDS``   RO     —           latched nanoseconds
0x008C   ``PPS_COUNT``         RO     —           latched PPS count
0x0090   ``WINDOW_DEFERRED``   RO     0           windows deferred, [15:0] channel 0,
                                                  [31:16] channel 1, each saturating
0x0094   ``WINDOW_FORCED``     RO     0           windows forced, same layout
0x0098   ``ITEMS_SUSPENDED``   RO     0           periodic occurrences suspended under a
                                                  quiet slice, same layout
0x009C   ``COMMIT_FRAME``      RO     0           effective frame ``E`` of the last accepted
                                                  commit
=======  ====================  =====  ==========  ================================================

Table accesses are answered by the unit that owns the table. If it does not
answer within 4,096 core cycles, the access ends with ``SLVERR``. Reserved bits
read as 0, address bits [1:0] are ignored, and reads of write-only registers
return 0. Written bits above a register's fields are ignored, also by the range
checks.

A write of ``MAP_LEAD`` while ``CONTROL.enable`` is set is refused, sets
``STATUS.lead_refused`` and raises ``EVT_LEAD_REFUSED``. A new lead applies
from the first build after a tick that found the block disabled, and a lower
lead only as far as no frame is built twice (see Frame schedule). The other
registers take effect at the next frame tick.

These writes are refused as well:

* a value outside its range in ``MAP_LEAD``, ``MAP_DEADLINE``,
  ``DRIFT_MARGIN``, ``ROUND_LIMIT``, ``FILTER_COUNT``, ``DISCOVERY_WINDOW``,
  ``DISCOVERY_LENGTH`` or the offset of ``RANGING_WINDOW``;
* a write of ``RANGING`` when the ranging queue of its channel holds 16
  requests, or when it names channel 1 in the single build;
* a write of an EqD entry when its channel's queue of host EqD writes is full
  (see Equalization);
* the writes that a pending commit refuses (see Commit).

Tables
------

Each table is a window of host words. Word ``k`` of an entry holds bits
``32k+31`` to ``32k`` of the packed entry, and word 0 is at the lowest address.

=======  ===================  ========  =======  =======  =============  ==========
Offset   Table                Entries   Words    Access   Banks          Owner
=======  ===================  ========  =======  =======  =============  ==========
0x1000   profile              4         2        RW       shadow/active  regs
0x1100   report counters      8         1        RO       —              rpt
0x2000   ONU                  256       1        RW       shadow/active  regs
0x1400   fronthaul queues     64        4        RO       —              cts
0x2400   ONU statistics       258       1        RO       —              evt
0x3000   periodic, channel 0  128       2        RW       shadow/active  plc
0x3400   periodic, channel 1  128       2        RW       shadow/active  plc
0x3800   EqD, channel 0       256       1        RW       run time       rng
0x3C00   EqD, channel 1       256       1        RW       run time       rng
0x4000   queue statistics     1,024     4        RO       —              evt
0x8000   service              1,024     4        RW       shadow/active  sla
0xC000   queue state          1,024     4        RO       —              rpt
=======  ===================  ========  =======  =======  =============  ==========

Host reads and writes of a shadowed table go to the shadow bank. The active
bank is what the scheduler uses.

Service entry (``service_entry_t``, 128 bits)
  ``valid``, ``onu``, ``tier``, ``policy``, ``weight``, reserved, then
  ``fixed_rate`` (integer words per frame), ``burst_size`` (words), reserved,
  ``assured_rate`` (words per frame with an 8-bit fraction), reserved,
  ``max_rate`` (words per frame with an 8-bit fraction). Rates and sizes are in
  64-bit words.

ONU entry (``onu_entry_t``, bits [4:0])
  ``active``, ``channels`` (bit c set if the ONU is on channel c), ``profile``.

Profile entry (``profile_entry_t``, 64 bits)
  reserved, ``cdr_lock_offset``, ``agc_reset_offset``, ``rx_reset_offset``,
  reserved, ``delimiter``, ``preamble``, ``guard``, all in words.

Periodic entry (``periodic_entry_t``, 64 bits)
  ``kind`` (0 unused, 1 fixed, 2 fronthaul), ``queue``, ``period_log2``,
  ``phase``, ``onu``, reserved, ``offset`` (start word), ``length`` (payload
  words). The entry occurs in every frame ``F`` with
  ``F mod 2^period_log2 == phase mod 2^period_log2``.

EqD entry (bits [17:0])
  The ONU's equalization delay in words. A host write is applied through the
  same path as a drift update (see Equalization) and reads return the value
  of the last committed map.

Queue statistics (four words, read only)
  Word 0 returns granted bytes [31:0] and latches the whole entry. Words 1 to
  3 of any queue return the entry latched by the last word 0 read of the
  table, as granted bytes [47:32], used bytes [31:0], and used bytes [47:32]
  in [15:0] with deadline misses in [31:16].

Queue state (four words, read only)
  Word 0 is the backlog in words of the last accepted report, which a
  timeline restart does not clear, word 1 the words in flight, word 2 the
  frame of the stored report in [15:0] and the last grant frame in [31:16],
  and word 3 the demand in words that a build would form now.

Fronthaul queues (four words, read only)
  Word 0 gives the slot's valid bit in [31] and its queue in [9:0], word 1
  the credit mirror of that queue in words and word 2 its outstanding
  admitted words.

Report counters (read only)
  Index 0 malformed records, 1 records for unknown or inactive queues, 2 stale
  reports, 3 lost in-flight words, 4 accepted reports, 5 accepted arrival
  records. Each saturates at 2^32 - 1.

ONU statistics (read only)
  Entry ``o`` below 256 gives the ONU's missing bursts while active in [15:0]
  and while deactivated in [31:16]. Entry ``256 + c`` gives the unexpected
  delimiters of channel ``c``. Counters saturate.

Commit
------

Writing 1 to ``COMMIT`` starts the table checks on the shadow banks. The
checks take ``E``, the effective frame, as ``NEXT_FRAME + 17`` when they
start. ``COMMIT_STATUS`` reads ``COMMIT_PENDING`` until the tick that accepts
or swaps the commit, and the failing check as soon as the checks end. When
every check passes, the commit is accepted at the next frame tick if that tick
builds ``E - 17``; a tick that passes while the checks run starts them again
with the new ``E``. ``E`` is then the first frame that
is neither planned nor open for booking, and the accepted ``E`` reads in
``COMMIT_FRAME``.

An accepted commit takes effect at frame ``E`` for every shadowed table and
shadowed register at once. The shadow and active banks swap at the tick that
builds ``E``, before that build reads any table, and ``EVT_COMMIT_DONE`` is
raised with the receiver frame of that tick. Every build before ``E`` uses
the old banks, except that the build of ``E - 1`` takes the periodic entries
of ``E`` that end its build limit from the new periodic, ONU and profile
tables. The cooperative path does not book any frame at or after ``E`` until
the swap, and after the swap it books them against the new tables. When a
tick finds building disabled, or is the first tick after a timeline restart
or after a tick without a build, a commit whose checks have passed and that
has not taken effect swaps at that tick. The first build after such a swap
skips the frame after the last one built (see Frame schedule). A timeline
restart ends the acceptance of a commit that has not swapped, so it waits for
that tick as a checked commit. A swap or a restart clears the accepted ``E``.
From the swap on, every frame that is still built or booked uses the new
tables and their entry indices, even a frame before ``E``. Bookings of a
fronthaul entry whose fields did not change stay. Those of any other entry are
dropped, each booked occurrence with one ``EVT_DEADLINE_MISS``, and their words
leave the outstanding count.
``COMMIT_FRAME`` keeps the ``E`` the checks took. A check run takes less than
one frame, and a ``COMMIT`` request in the two cycles after a tick starts its
checks only when that tick's build has been counted.

``STATUS.commit_pending`` stays set from the request until the swap, and the
hardware then copies the new active bank into the new shadow bank. Host
writes to a shadowed table or register and writes of 1 to ``COMMIT`` are
refused with ``SLVERR`` from the request until the swap, and host accesses to
a shadow bank wait during the copy. When a check fails, nothing changes, the
failing check is the first in the order below, and ``EVT_COMMIT_REFUSED`` is
raised.

The checks that take a drift margin, ``PERIODIC_OVERLAP``, ``CARRIED_TAIL``
and ``WINDOW_CAPACITY``, use the value last written to ``DRIFT_MARGIN`` when
the checks start, even when no tick has put it in force yet. A later write of
``DRIFT_MARGIN`` is not judged again.

====================  =============================================================
Status                Check on the shadow banks
====================  =============================================================
``PERIODIC_ORDER``    Used periodic entries are sorted by offset, unused ones last.
``PERIODIC_OVERLAP``  No two entries that can occur in the same frame overlap. For
                      any entries A and B that can occur in consecutive frames, A in
                      ``F`` and B in ``F + 1``, the footprint of A does not overlap
                      the footprint of B moved up by 48,600 words. This holds
                      whether A runs past word 48,599 or B starts before word 0.
                      Footprints are taken with overhead.
``CARRIED_TAIL``      No footprint of an entry of the shadow table that occurs in ``E``
                      overlaps the footprint of an entry of the active table that occurs
                      in ``E - 1``, positions taken relative to word 0 of ``E`` and each
                      footprint with the drift margin and the profiles of its own
                      table.
``SERVICE_RATE``      For every valid service entry, ``fixed_rate + assured_rate``
                      is at most ``max_rate``.
``SERVICE_BURST``     For every valid service entry, ``burst_size`` covers the
                      longest fixed periodic entry of its queue on any channel, and at
                      least one frame of ``max_rate``.
``ONU_RANGE``         Valid service entries of one ONU occupy one contiguous range of
                      queue indices. Entries that are not valid may lie inside it.
``PROFILE_OFFSET``    Every strobe offset is at most ``guard + preamble + delimiter``
                      of its profile.
``WINDOW_CAPACITY``   Every quiet window that can be planned leaves the assured
                      service of its channel whole. The conditions are listed below.
====================  =============================================================

``WINDOW_CAPACITY`` is judged when a discovery window can be planned
(discovery enabled and ``DISCOVERY_LENGTH`` not zero) or a directed ranging
window can be planned (the length of ``RANGING_WINDOW`` not zero), and passes
otherwise. It uses the service interval ``k`` and the phases of the shadow
tables, the shadow ``DISCOVERY``, ``DISCOVERY_WINDOW``, ``DISCOVERY_LENGTH``,
``RANGING_WINDOW`` and ``REPORT_POLL`` registers, the shadow ONU, profile and
periodic tables, and the drift margin given above. Every used entry of the
periodic table counts in ``F`` and ``R``, and every entry that the terms name
counts in ``V`` and ``U``, whether or not its ONU is active or on the
channel.

A window at offset ``o`` with length ``L`` touches ``floor((o + L - 1) /
48600) + 1`` frames. Let ``wd`` be the frames a discovery window touches (0
when none can be planned), ``wr`` the frames a directed ranging window
touches (0 when none can be planned), ``w = max(wd, wr)`` and ``J = ceil(w /
k)``, the number of services of one queue that one window can cover. ``P`` is
the discovery period, where 0 counts as 1. An assured queue is a valid entry
with a non-zero ``assured_rate`` whose tier is not ``TIER_FRONTHAUL``. The
check fails when any of these holds:

* ``wd`` is above 6, so the window would reach past the frames that the
  window plans hold;
* a discovery window can be planned and ``P`` is below ``wd + k``, so some
  queue would find no frame to be served in between two discovery windows;
* ``(J + 1) * k`` is above 8, so an 8-frame span could lie between two
  services of a queue;
* an assured queue has ``max_rate - 256 * fixed_rate`` below ``(J + 1) *
  assured_rate`` (in 1/256 words), so its credit cannot refill the words
  served in advance;
* an assured queue has ``256 * burst_size`` below ``(2 * J + 1) *
  assured_rate``, so its caps cannot hold the words of a window on each
  side of one service;
* on some channel ``c`` and for some phase ``p`` below ``k``, the words of a
  service frame are above 48,600:

  ``k * (2 * J + 1) * S(c, p) + V(c, p) + U(c, p) * G + F(c) + R(c) + O >
  48600``

The home channel of a service entry is the channel its policy names (channel
0 in the single build). A queue of phase ``p`` on channel ``c`` is a valid
entry whose tier is not ``TIER_FRONTHAUL``, whose phase modulo ``k`` is ``p``
and whose home channel is ``c``. For a profile, ``ovh = 2 * m + guard +
preamble + delimiter``, where ``m`` is ``DRIFT_MARGIN``, and the ``ovh`` of a
queue or periodic entry is that of its ONU's profile. The terms are these.

=============  ==============================================================
Term           Meaning
=============  ==============================================================
``S(c, p)``    The sum of the integer part of ``assured_rate`` over the assured
               queues of phase ``p`` on channel ``c``.
``V(c, p)``    The sum of ``ovh`` over the queues of phase ``p`` on channel ``c``
               that the assured pass can grant. These are the assured queues, and
               every queue of the phase when the poll interval is not zero.
``U(c, p)``    The number of queues of phase ``p`` on channel ``c`` when the poll
               interval is not zero, and 0 otherwise.
``G``          The poll grant words of ``REPORT_POLL``.
``O``          The largest ``ovh`` of the four profiles.
``F(c)``       The largest sum, over the frames, of ``length + ovh + O`` taken
               over the used entries of channel ``c``'s periodic table that occur
               in that frame. The ``O`` of each entry pays for the gap that
               follows its footprint.
``R(c)``       ``max(MAX_SPAN, e) + h``, where ``e`` is the largest ``offset +
               length + m - 48600`` and ``h`` the largest ``pre - offset`` over the
               used entries of channel ``c``'s periodic table, each floored at 0,
               with ``pre = ovh - m``. A frame can lose these words to the tail
               carried in and to an entry of the next frame whose footprint
               starts early.
=============  ==============================================================

The words condition bounds what the allocator and placement spend in a
service frame, which holds no slice on the home channel. A queue served in
advance and after a window is granted at most ``(2 * J + 1) * k`` assured
rates in one build. A queue that was idle can gather an allowance of up to
``k * burst_size`` words and take it in one build, which the condition does
not count. Services lost to an ONU blocked by an EqD move are not covered
either. A queue whose ``max_rate`` and ``burst_size`` equal its
``assured_rate`` has no room for the words served on both sides of a window,
so any configuration in which a window can be planned refuses it.

Events and interrupts
---------------------

Every unit reports events on one event bus into a 64-entry FIFO of
``(type, identifier, frame, data)``. The data is zero unless the table below
gives it.

========================  ============================  =========================
Type                      Identifier                    Cause
========================  ============================  =========================
``EVT_COMMIT_DONE``       0                             tables swapped
``EVT_COMMIT_REFUSED``    commit status                 a check failed
``EVT_LEAD_REFUSED``      0                             MAP_LEAD written while enabled
``EVT_MAP_FALLBACK``      channel                       fallback map committed
``EVT_MAP_LOST``          channel                       frame lost
``EVT_BUILD_OVERRUN``     channel                       build not done by the deadline
``EVT_FIXED_DROPPED``     queue                         fixed grant dropped by an EqD move
``EVT_GRANT_REFUNDED``    queue                         grant left unplaced
``EVT_ITEM_SUSPENDED``    queue                         periodic occurrence left
                                                        out under a quiet slice,
                                                        data is the channel
``EVT_REPORT_DROPPED``    reason (0 malformed,          report or arrival record dropped
                          1 unknown, 2 stale)
``EVT_INFLIGHT_LOST``     queue                         in-flight words cleared as lost
``EVT_MISSING_BURST``     ONU                           expected burst missing
``EVT_UNEXPECTED_DELIM``  channel                       delimiter outside every window
``EVT_EQD_UPDATE``        ONU                           EqD update issued
``EVT_RANGING_RESULT``    ONU                           ranging measurement, data
                                                        [18:0] pulse word less
                                                        window start, [19] channel
``EVT_WINDOW_DEFERRED``   channel                       window deferred one frame
``EVT_WINDOW_FORCED``     channel                       window forced at maximum
                                                        deferral
``EVT_RANGING_REQUEUED``  ONU                           planned ranging request
                                                        returned to the queue
``EVT_RANGING_SILENT``    ONU                           quiet window without a
                                                        pulse, data [19] channel
``EVT_DEADLINE_MISS``     queue                         admitted booking not delivered
``EVT_BOOKING_LOST``      queue                         booking dropped by a fallback
                                                        or lost map
``EVT_TIMELINE_RESTART``  0                             word domain restarted
``EVT_TIME_STEP``         step count                    time of day stepped
========================  ============================  =========================

The frame of an event is the low 16 bits of the lost, fallback or overrun
frame for the map emitter's events, of the booked frame for
``EVT_DEADLINE_MISS`` and ``EVT_BOOKING_LOST``, of the effective frame for
``EVT_EQD_UPDATE``, of the map's frame for ``EVT_MISSING_BURST``, of the frame
built for the placement events, and of the window's frame ``P`` (see Quiet
windows) for the window, ranging and requeue events. It is 0 for
``EVT_TIMELINE_RESTART`` and the receiver frame for the other events, which is
0 after a core reset until the first tick.

The FIFO takes every event in the cycle it is raised, from all units and
channels at once, so a unit may raise an event in every cycle and never
waits for the FIFO. The events that one tick causes on both channels are
raised in one cycle. Events leave the FIFO in the order they were raised.
Events raised in the same cycle leave in the order of their sources in the
table below, channel 0 before channel 1 within a row.

An event is dropped only when the FIFO is full. When the FIFO fills within a
cycle, it keeps the events of the earlier sources of that cycle and drops the
rest. Each dropped event adds one to the drop count of ``EVENT_STATUS``, which
stops at 65,535.

=====  ==========================  ==============================================
Order  Source                      Types
=====  ==========================  ==============================================
1      register block              ``EVT_COMMIT_DONE``, ``EVT_COMMIT_REFUSED``,
                                   ``EVT_LEAD_REFUSED``
2      time base                   ``EVT_TIMELINE_RESTART``, ``EVT_TIME_STEP``
3      reports and arrivals        ``EVT_REPORT_DROPPED``, ``EVT_INFLIGHT_LOST``
4      cooperative bookings        ``EVT_DEADLINE_MISS``, ``EVT_BOOKING_LOST``
5      placement, per channel      ``EVT_FIXED_DROPPED``, ``EVT_GRANT_REFUNDED``,
                                   ``EVT_ITEM_SUSPENDED``
6      map emitter, per channel    ``EVT_MAP_FALLBACK``, ``EVT_MAP_LOST``,
                                   ``EVT_BUILD_OVERRUN``
7      equalization, per channel   ``EVT_EQD_UPDATE``, ``EVT_RANGING_RESULT``,
                                   ``EVT_WINDOW_DEFERRED``, ``EVT_WINDOW_FORCED``,
                                   ``EVT_RANGING_REQUEUED``, ``EVT_RANGING_SILENT``
8      receiver results, per       ``EVT_MISSING_BURST``, ``EVT_UNEXPECTED_DELIM``
       channel
=====  ==========================  ==============================================

Interrupt causes set a bit of ``IRQ_STATUS``. ``irq_o`` is high while any
status bit with its mask bit set is high.

====  =====================  =========================================
Bit   Cause                  Set when
====  =====================  =========================================
0     ``IRQ_EVENT_FIFO``     the event FIFO is not empty
1     ``IRQ_EVENT_DROP``     an event was dropped
2     ``IRQ_COMMIT``         a commit finished or was refused
3     ``IRQ_MAP_FALLBACK``   a fallback map was sent
4     ``IRQ_MAP_LOST``       a frame was lost
5     ``IRQ_MISSING_BURST``  a burst of an active ONU was missing
6     ``IRQ_DEADLINE_MISS``  an admitted booking was missed
7     ``IRQ_TIME``           time stepped or the timeline restarted
====  =====================  =========================================

Frame schedule
--------------

The word domain's frame start reaches the core as a frame tick that names the
receiver frame ``R`` that has just begun. When ``CONTROL.enable`` is set and the
word domain is up, every tick starts the build of one frame ``T``. The first
build after a tick that found the block disabled, or after a timeline restart,
builds ``T = R + L``, unless a frame at or after ``R + L`` has already been
built since the last timeline restart. Then it builds the frame after the last
one built, so that no frame is built twice. When the tables have swapped since
the last build at a tick that found building disabled, or at the first tick
after one, it builds no frame before the second frame after the last one built.
The frame after the last one built then stays unbuilt, because the tail that
the last build carries into it was placed against the head items of the old
tables, and ``CARRIED_TAIL`` compares the new tables only with the old ones at
``E``. Every later build builds the frame
after the previous one. Frame numbers are compared by their signed 32-bit
difference. A build restarts the frame count when it is the first since a
timeline restart or does not build the frame after the previous build.
Clearing and setting ``CONTROL.enable`` between two ticks does not restart the
count. A pending commit swaps the tables one cycle after the tick, and the
build starts one cycle after that.

A host that lowers ``MAP_LEAD`` therefore keeps building disabled for at least
as many ticks as the lead drops. With fewer disabled ticks, the block goes on
building ahead of the new lead, by the drop less the disabled ticks, until a
later stop lets ``R + L`` pass the last frame built or the timeline restarts.
Raising the lead leaves the frames between the last one built and ``R + L``
unbuilt.

The build of frame ``T`` runs these steps, on every channel at once:

1. Planning. The quiet slices of ``T - 1``, ``T`` and ``T + 1`` and the EqD
   updates that take effect in ``T`` or are held from it are fixed, and the
   window that opens in ``T + 16`` is planned (see Quiet windows).
2. Reserved list. Placement lists the reserved items of ``T``, works out the
   gaps between them and preloads the fixed grants into the allocator.
3. Allocation. The refill and assured pass, the non-assured rounds, the
   best-effort rounds and the final sweep.
4. Placement. Appends, gap filling and the merge into the map buffer.
5. Emission. The map is sealed, sent, and committed when its ``tlast`` beat is
   accepted.
6. Replay. The committed map is read once more to load the expected arrivals,
   the granted byte counters and the EqD table.

Steps 1 to 4 finish within 18,000 core cycles of the tick. Rates, weights,
tables and counters are those active at the build's start.

Reserved list
-------------

In this section and the next, ``m`` is ``DRIFT_MARGIN`` and, for an ONU of
profile ``p``, ``pre = m + guard[p] + preamble[p] + delimiter[p]`` and ``ovh =
pre + m``. Positions are words relative to word 0 of frame ``T`` and may pass
48,599. A footprint ``[a, b)`` covers words ``a`` to ``b - 1``.

The reserved items of ``T`` on channel ``c`` are:

* The carried tail. When the previous build was of ``T - 1``, its last
  footprint end ``E`` above 48,600 leaves the item ``[0, E - 48600)``. It is
  not sent again.
* The quiet slices of ``T`` (see Quiet windows), each with its own range as
  footprint. The slice of a window that opens in ``T`` becomes the window's
  grant record.
* Every periodic entry of channel ``c`` that occurs in ``T`` (see the periodic
  entry format), with footprint ``[offset - pre, offset + length + m)`` for the
  profile of the entry's ONU. A fixed entry whose ONU is inactive or not on
  channel ``c`` is left out. A fixed entry whose ONU is blocked for ``T`` by a
  large EqD move is left out with ``EVT_FIXED_DROPPED``. A fronthaul entry of
  a blocked ONU holds no booking in ``T`` (see Equalization), so emission
  leaves it out of the map. A fixed or fronthaul
  entry whose footprint meets a quiet slice is suspended: it is left out,
  counted in ``ITEMS_SUSPENDED`` and reported with ``EVT_ITEM_SUSPENDED``. The
  footprint is compared with the slices of ``T``, with those of ``T - 1``
  (shifted down by 48,600) when it starts below 0, and with those of ``T + 1``
  (shifted up by 48,600) when it ends above 48,600. A suspended fixed entry is
  not preloaded, so its fixed credit is kept. A fixed entry left out for an
  inactive or blocked ONU is not compared with the slices.

The build limit is ``48600 + min(h, MAX_SPAN)``, where ``h`` is the smallest
footprint start among the periodic entries of channel ``c`` that occur in
``T + 1`` (with no entry left out), or ``MAX_SPAN`` when there are none, and
``h`` is 0 when ``T + 1`` holds a quiet slice of the channel, wherever the
slice starts. ``h`` is negative when such an entry's footprint starts in
frame ``T``, and the limit is then below 48,600. The gaps are the maximal runs of words in ``[0, limit)``
that no reserved footprint covers, in ascending order, each with a start
``gs`` and an end ``ge``. Footprint starts below 0 count as 0.

The budget handed to the allocator for channel ``c`` is:

* capacity: the sum of the gap lengths less ``n * ovh_max``, floored at 0,
  where ``n`` is the number of gaps and ``ovh_max`` is the largest ``ovh`` of
  the four profiles;
* slots: ``MAX_GRANTS`` less the reserved items that become grant records
  (the window that opens in ``T``, the fixed entries, the fronthaul entries)
  less ``max(n - 1, 0)``, floored at 0. Gap filling splits a record only to move on
  to the next gap, so the last gap needs no slot of its own, and a map with
  one gap and no reserved record holds ``MAX_GRANTS`` grant records.

The fixed preload gives the allocator the queue and length of every fixed
entry kept in the list, in table order.

Allocation
----------

The allocator keeps, per queue, its deficit, the last frame it was granted
and the grants of the current build. Its buckets hold, per queue, the general
credit, the fixed credit and the assured allowance, each a word count with an
8-bit fraction. The fixed credit is capped at ``burst_size``. The general
credit and the allowance are capped at ``min(k * burst_size, 65535)`` words,
where ``k`` is the service interval below. After every commit, each service
entry that became valid or changed has its bucket set to zero general credit,
zero allowance and a fixed credit of ``burst_size``. Deficits and last grant
frames start at zero and "never".

A build that a timeline restart cuts short may already have written part of
this state, so every timeline restart, whether or not a build was running,
returns it to fixed values. Every bucket is set as a commit sets that of a new
or changed service entry, with nothing carried past the cap, every deficit is
0, every last grant frame is "never", and both round start pointers and the
assured start pointer return to queue 0. Refunds not yet netted are kept, and
the first final sweep of the new timeline nets them together with the refunds
of the maps replayed after the restart (see Map emission). The first build of
the new timeline may wait for this clear and still meets the bound of the
Frame schedule on steps 1 to 4.

Service interval
  The refill and assured pass serves each queue once every ``k`` frames,
  where ``k`` is 1, 2, 4 or 8. A queue is in phase in frame ``T`` when
  ``T mod k`` equals its phase. The phases are numbered over the valid
  service entries whose tier is not ``TIER_FRONTHAUL``, in index order. The
  assured queues among them, those with a non-zero ``assured_rate``, take
  the ranks 0, 1, 2 and on, and the phase of rank ``r`` is ``r mod k``. The
  other entries take their own ranks in the same way, and the phase of rank
  ``r`` is ``(k - 1 - r) mod k``. The assured queues thus fill the phases
  from the first and the other entries from the last, and neither depends
  on how the host numbers its queues. ``k`` and the phases are worked out by
  the commit checks from the shadow tables and take effect with them at the
  swap, and ``k`` is 1 after a core reset. Let ``N(c, k, p)`` be the number
  of valid service entries whose tier is not ``TIER_FRONTHAUL``, whose policy
  allows channel ``c`` and whose phase is ``p``, and ``U(c)`` the number
  of used entries (fixed or fronthaul) of the periodic table of channel
  ``c``. ``k`` is the smallest of 1, 2, 4 and 8 for which ``N(c, k, p) + 2 *
  U(c)`` is at most ``MAX_GRANTS`` on every channel ``c`` and for every
  ``p``. The term ``2 * U(c)`` covers the records of the periodic entries
  and the splits at the gaps between them, so the queues of one phase always
  find a slot. With 1,024 valid queues on one channel and no periodic entry,
  ``k`` is 2.

A queue is eligible on channel ``c`` when its entry is valid, its ONU is
active, on channel ``c`` and not blocked for ``T`` on ``c``, and its policy
allows ``c``. Policies ``POLICY_CH0`` and ``POLICY_CH1`` allow one channel.
``POLICY_BOTH_CH0`` and ``POLICY_BOTH_CH1`` allow both and name the home
channel. In the single build every policy means channel 0.

Granting ``want`` words to queue ``q`` of ONU ``o`` on channel ``c`` works on
the channel's capacity and slots. The overhead is ``ovh`` of ``o``'s profile
unless ``o`` already has dynamic words on ``c`` in this build, and the slot cost
is 1 unless ``q`` already has dynamic words on ``c``. When the slots are fewer
than the slot cost, or the capacity is not above the overhead, nothing is
granted. Otherwise ``x = min(want, capacity - overhead)`` words are granted, and
the capacity drops by ``x`` plus the overhead and the slots by the slot cost. A
queue allowed on both channels is granted on its home channel first and then
the rest of ``want`` on the other. Fronthaul queues (``TIER_FRONTHAUL``) never
get dynamic grants.

Refill and assured pass
  Queues are visited in index order, starting at the assured start pointer
  (0 after reset) and wrapping. Every valid entry is refilled: the general
  credit gains ``max_rate - fixed_rate``, the fixed credit gains
  ``fixed_rate`` and the allowance gains ``assured_rate``, each then capped.
  A queue is served in the build of ``T`` when it is in phase and ``T`` holds
  no quiet slice on its home channel. A queue that is not served gets no
  grant from this pass, and its allowance and credit keep what they gained.

  For a served queue, let ``C`` be the integer words of the credit, ``D``
  the demand from report ingest and ``F`` the queue's preloaded fixed words.
  ``J`` is the number of frames ``T + k``, ``T + 2k``, and so on that hold a
  quiet slice on the queue's home channel, counted from ``T + k`` up to the
  first that holds none and at most ``8 / k - 1``. ``A`` is the integer words
  of the allowance plus the integer part of ``J * k * assured_rate``, at most
  65,535, so a queue whose next services fall under a window is served their
  assured words in advance. A frame holds a slice when a window planned
  before the build start of ``T`` covers any of its words. When the queue's
  ONU has an update held by an assured hold in the build of ``T``, on any
  channel, and ``J`` is 0, ``J`` is 1 (see Assured holds). The
  dynamic demand is ``max(D - F, 0)``. The assured request is ``min(dynamic
  demand, A)``. When ``REPORT_POLL`` is enabled and the last grant of the
  queue lies ``interval`` or more frames before ``T`` (or never happened),
  the request is raised to at least the poll words. The request is then
  capped at ``C`` and granted. The allowance loses the granted words, but at
  most its own integer words, so its fraction stays. If a served queue's
  request is not fully granted because capacity or slots ran out, the next
  build's assured start pointer is the first such queue.

  The words a queue was not served under a window stay in its allowance and
  credit, which keep refilling, and its first service after the window pays
  them. The commit checks make the caps hold them (see ``WINDOW_CAPACITY``).

  A served queue whose ONU is blocked for ``T`` on every channel that the
  queue may use is granted nothing by the pass, and the pointer stays. Its
  allowance and credit keep the words for its next service ``k`` frames
  later. The assured holds of the Equalization section keep a large EqD move
  out of the service frames of the ONU's assured queues, so a queue is
  blocked in a frame where it is served only in the cases that section
  lists.

Rounds
  Then up to ``ROUND_LIMIT`` rounds over ``TIER_NON_ASSURED`` queues, then up to
  ``ROUND_LIMIT`` rounds over ``TIER_BEST_EFFORT`` queues. A round visits every
  queue in index order from the tier's round start pointer and wrapping. An
  eligible queue of the tier with remaining demand and remaining credit (both
  net of its grants in this build) adds ``weight * QUANTUM`` to its deficit,
  saturating at ``2^24 - 1``, and is granted ``min(deficit, remaining demand,
  remaining credit)``, which the deficit loses. A queue of the tier with no
  remaining demand has its deficit cleared. A tier's rounds stop after a round
  that granted nothing. The tier's round start pointer then moves to the queue
  after the last one granted in that tier, if any.

Final sweep
  Every queue is visited once, in index order from 0. Its bucket is debited once:
  the general credit loses its dynamic words plus the fronthaul words sealed
  since the last sweep and gains the refunds of the previous frame, the fixed
  credit loses its fixed words, and the allowance gains the refunds (each
  floored at 0 and capped). Its words in flight grow by dynamic, fixed and
  sealed fronthaul words less refunds. Its dynamic words on each channel go to
  placement as one record per queue and channel, in queue order. The grants of
  the build are then cleared.

Refunds of frame ``T`` (from placement, a fallback or a lost map) are netted in
the final sweep of frame ``T + 1``.

Placement
---------

Placement receives the final sweep's records for its channel and totals them
per ONU.

Appends
  The fixed entries of the reserved list are visited in start order. A fixed
  entry of ONU ``o`` takes ``o``'s dynamic records if ``o`` has not been
  appended yet and the free words between the entry's footprint end and the
  next footprint start (or the limit) are at least ``o``'s total. The records
  follow the fixed grant's payload with no gap, in queue order, and the
  entry's footprint end moves by the total.

Gap filling
  A cursor walks the gaps left after the appends, from the first. The ONUs
  not appended are served in queue order, each as one burst of its records in
  queue order. To open a burst, the cursor needs ``ovh + 1`` words before the
  gap end, else it moves to the next gap. An open burst's payload starts at
  the cursor plus ``pre``. A record takes as many of its words as fit before
  ``ge - m``. When words remain, the burst is closed at the gap end and a new
  burst opens in the next gap for the remaining words, as a new record of the
  same queue. When an ONU's records are done, the cursor moves to the payload
  end plus ``m``. Words that find no gap, or would make the map exceed
  ``MAX_GRANTS`` records, are refunded with ``EVT_GRANT_REFUNDED``.

Merge
  The reserved items that become records and the cursor's records are merged
  by start word into the map buffer. The largest footprint end of the frame is
  the tail carried into ``T + 1``.

The first record of every burst has the ``first`` flag. Fixed entries carry
``fixed``, fronthaul entries ``fronthaul`` and quiet windows ``ranging``, and
each of these starts its own burst. A record's ``profile`` is its ONU's.

Map emission
------------

When its build is done, the map of ``T`` is sealed: no booking can change
frame ``T`` afterwards. A fronthaul entry is then sent with the words booked in
that occurrence as its length, and left out when nothing is booked. The map is
the header, the EqD update records, then the grant records.

If the map's ``tlast`` beat has not been accepted ``MAP_DEADLINE`` cycles after
the build started, the emitter lets the beat it holds be accepted, sends an
abort record for ``T`` with ``tlast`` and then the fallback map of ``T``: a
header of kind fallback, the EqD update records and the fixed grant records
only. If the fallback is not committed by the next tick, the emitter finishes
the beat it holds, sends an abort record for ``T``, and ``T`` is lost. An
abort always follows the held beat, even when that beat completed the map.
An abort is owed only for a map whose header has been sent, and the emitter
never starts a map while an abort is owed. A map whose build is not done by the
deadline is lost with ``EVT_BUILD_OVERRUN`` and ``EVT_MAP_LOST``, and nothing
of it is sent. A fallback map carries no quiet window.

A map commits when the framer accepts its ``tlast`` beat, at the latest in
the cycle in which the core sees a timeline restart. Such a map is
committed in full. The emitter goes on offering a held beat after the
restart, and a map whose ``tlast`` beat you accept after that cycle is not
committed and raises no event. The emitter follows that beat with an abort
record for the map's frame, and you must drop the map on it.

A committed map, normal or fallback, is replayed. Each burst gives an expected
arrival with the strobe offsets of its profile at replay time, flagged
deactivated when its ONU is inactive, each quiet window gives an expected
window, and each EqD record gives an EqD notice to the receiver control. Every
grant record of a queue adds ``length * 8`` to the queue's granted bytes.
Grant records dropped by a fallback and every grant record of a lost map are
refunded. A fallback or lost map raises one ``EVT_DEADLINE_MISS`` and one
``EVT_BOOKING_LOST`` per fronthaul record with bookings, and the deadline
misses of the queue statistics count records.

A timeline restart does not cut the replay of a map that was committed or lost
before it. The map's granted bytes are still counted and its dropped grant
records still refunded (see Allocation for the netting), so the queue
statistics count every such map in full. Only its expected arrivals and EqD
notices are dropped, because they belong to the old timeline. Its fronthaul
bookings raise no further deadline miss (see Clocks and resets). Fronthaul
words sealed before a restart that no final sweep has reached are debited in
the new timeline's first final sweep, join the words in flight, and are cleared
as lost two frames later with ``EVT_INFLIGHT_LOST``. Those of the queues that a
final sweep cut by the restart had already reached count as swept and are
cleared with the words in flight, with no event.

Report ingest
-------------

Report ingest takes the records of every channel, one at a time, and applies
each atomically. The order between records of different channels is free.
Records of one channel are applied in order. The report port takes no record
from a build's start until its final sweep has debited the buckets, which lies
within the bound of the Frame schedule on steps 1 to 4, so the framer must hold
its records meanwhile.

Frame numbers in records are the low 16 bits of the frame. Two of them are
compared by their signed 16-bit difference, and a difference of exactly
``-2^15`` counts as older. A frame ahead of the receiver frame never ages or
expires.

A record with status 3, or a report with non-zero reserved bits, is dropped as
malformed. A record for a queue that is not valid or whose ONU is inactive is
dropped as unknown. A report older than the stored one (serial 16-bit frame
comparison) is dropped as stale. Otherwise a report stores the backlog in
words (``ceil(bytes / 8)``, saturating at ``2^24 - 1``) with its frame, and
clears the words in flight when its frame is at or after the last grant frame.
An arrival record removes its granted words from the words in flight (floored
at 0), and a received or runt record adds its received bytes to the queue's
used bytes.

The demand read by the allocator is zero when no report is stored, or when
``AGE_LIMIT`` is not zero and the report is ``AGE_LIMIT`` or more frames older
than the receiver frame. Otherwise it is the backlog less the words in flight,
floored at 0. When the receiver frame is two or more frames past the last
grant frame, the remaining words in flight are cleared and counted as lost
before the demand is formed.

Equalization
------------

Each channel keeps an EqD table. A match's residual feeds a filter per ONU.
A zero residual resets the ONU's count, a residual equal to the previous one
counts up, and any other residual restarts the count at 1. When the count
reaches ``FILTER_COUNT``, an update to the current EqD less the residual is
queued and the count is reset. A host write of an EqD entry queues an update
to the written value. Each channel queues at most ``EQD_QUEUE_DEPTH`` host EqD
writes whose updates no build has taken yet. A build takes an update when it
puts it into its map or holds it, so retried and held updates do not count. A
host write of an EqD entry that finds its channel's queue full is refused with
``SLVERR`` and changes nothing, neither the queue nor the table.

An update completed by a burst of the map of frame ``F`` is queued for the
build that starts at the tick of frame ``F + 2``, so its timing does not depend
on clock-crossing delays. A host write is queued for the next build. At each
build, up to ``MAX_EQD_PER_FRAME`` updates take effect in the frame being built
and go into its map. The updates of a lost map come first, then a held update
that is due (see Holds of fronthaul ONUs below), then the updates of assured
holds that are due (see Assured holds below), then the queued updates, oldest
first. An update that moves an ONU's EqD by more than its profile's guard, a
large move, blocks that ONU for the frame: it gets no burst in it, neither
fixed, dynamic nor fronthaul. Each update is judged as a large move against
the EqD that the table holds at the build, before any update of the same map.
The table changes when the map commits, normal or fallback. Every update of a committed map is written to the table and raises
its ``EVT_EQD_UPDATE``, even when a timeline restart comes while the updates
are written, because the ONUs were sent the new EqD in that map. When the map is
lost, its updates are queued again ahead of every other update. While an update
of an ONU waits in the queue, and for bursts of maps before the effective frame
of its latest update, the ONU's residuals are ignored. An update that would
take the EqD below 0 sets it to 0. A host write does not change the filter.

Holds of fronthaul ONUs
  A booking can lie in any frame up to ``BOOKING_HORIZON`` frames after the
  receiver frame, so a large move must not take effect in a frame that holds a
  booking of its ONU. The build decides a queued update against the periodic
  table in force at the frame being built. A large move of an ONU that has a
  fronthaul entry on the channel holds that ONU. From the build that decides
  it, admission treats every occurrence of the ONU's fronthaul entries on the
  channel as blocked, until the first build after the commit, normal or
  fallback, of the map that carries the update. A lost map keeps the hold for
  the retried update, and a retried large move of an ONU that has a fronthaul
  entry by then holds it from the retry on.

  When no fronthaul queue has admitted words outstanding and no request is
  being booked, no booking exists, and the update takes effect at once.
  Otherwise the update leaves the queue and is held. It takes effect at the
  first build of a frame at least ``BOOKING_HORIZON + 1`` frames after the
  receiver frame ``R`` of the build that held it, if that build has an update
  slot left after the updates of a lost map. Every booking of the ONU was made
  before the hold and lies in a frame up to ``R + BOOKING_HORIZON``, so the
  blocked frame holds none, and every admitted request still arrives by its
  deadline. While every tick builds, a held update takes effect
  ``BOOKING_HORIZON + 1 - L`` frames later than it would have without the hold,
  at map lead ``L``.

  Each channel holds at most one update. A build stops taking updates when
  the next one is of the held ONU, or is a large move of a fronthaul ONU
  while an update is held or while that ONU is still held. That update and
  every later one stay queued in their order for the next build. A held update
  does not depend on the DU, so the update of an ONU booked in every frame
  still takes effect, and an update stopped behind a hold waits for that hold
  to end. A held update raises ``EVT_EQD_UPDATE`` when its map commits, as
  every other update does. Requests refused while their ONU is held get the
  reason ``BLOCKED``, and a timeline restart drops a held update with the
  queued ones.

Assured holds
  A large move must not block an ONU in a frame where one of its assured
  queues is served. Let ``k`` be the service interval in force at the build
  of ``T`` on channel ``c``. A queued update that the rules above let take
  effect in ``T`` at once, as a large move, is held instead by an assured
  hold when all of the following are true.

  * ``k`` is 1, 2 or 4.
  * The ONU has an assured queue in phase in ``T``. That is a valid service
    entry of the ONU whose tier is not ``TIER_FRONTHAUL``, whose
    ``assured_rate`` is not zero and whose phase is ``T mod k``, whatever its
    policy.
  * Neither ``T`` nor ``T + 2k`` holds a slice on channel ``c``, with a slice
    taken as for ``J`` in the Allocation section.
  * No update taken earlier in this build blocks the ONU on channel ``c``.
  * Fewer than ``MAX_EQD_PER_FRAME`` updates are held by assured holds on
    channel ``c``.

  The held update leaves the queue and is due at frame ``T + k``. It takes
  effect at the first build of a frame at or after that, as the rest of this
  section describes for any update, so the frame it blocks is ``T + k`` while
  every tick builds. The updates of assured holds of a channel leave in the
  order in which they were held. One that is due waits behind an earlier one
  that is not, and one that finds no update slot waits for the next build.

  In the build of ``T``, the allocator serves every in-phase assured queue
  of a held ONU with the advance of one quiet frame, as it does before a
  slice. Frame ``T + k`` then acts for that ONU as a slice does for every
  queue. The ONU is not served in it, and its first service after it pays
  the allowance kept, as after a window. ``T + 2k`` holds no slice, so the
  run of lost services is one frame long, which the caps of ``k *
  burst_size`` hold.

  A build stops taking updates when the next one is of an ONU that has an
  update held by an assured hold on the channel, so the updates of an ONU
  keep their order. When the held update is a large move of an ONU with a
  fronthaul entry on the channel, the fronthaul hold of that ONU starts at
  the build of ``T``, as for an update that takes effect at once, and lasts
  until the first build after the commit of the map that carries the update.
  The update is decided against the fronthaul rule first. One that goes to
  the wait register of the fronthaul hold is never held by an assured hold.
  The EqD table changes and ``EVT_EQD_UPDATE`` is raised at the commit of
  the map that carries the update, normal or fallback, as for every other
  update. A timeline restart drops the updates of assured holds with the
  queued ones. A build that restarts the frame count keeps them.

  The following updates are never held by an assured hold, and you should
  expect the assured rate to suffer from them.

  ==============================  ============================================
  Update                          Effect on an assured queue in phase in ``T``
  ==============================  ============================================
  any, at ``k = 8``               The queue loses its service in ``T``. Its
                                  next service is at ``T + 8``, so an 8-frame
                                  span that holds ``T`` holds no service, and
                                  the queue can miss its assured rate.
  kept in ``T`` by a slice in     The queue loses its service in ``T``. Its
  ``T + 2k``, by the limit of     service at ``T + k`` pays the allowance
  holds, or because an earlier    kept, up to the cap.
  update blocks the ONU
  retried after a lost map, or    The update is not decided again. When it
  released from the wait          blocks a service frame, the queue loses
  register of a fronthaul hold    that service, and when its next service
                                  falls under a slice, it gets no assured
                                  words for ``3 * k - 1`` frames.
  of an assured hold, taking      As for a retried update. The advance served
  effect after ``T + k``          in ``T`` covered ``T + k`` only.
  ==============================  ============================================

Quiet windows
-------------

A quiet window is a range of the receiver timeline on one channel in which no
granted burst may arrive, so that ONUs with an unknown or stale EqD can
answer. A window opens at word ``start`` of frame ``P`` and covers the
absolute words ``[P * 48600 + start, P * 48600 + start + length)``, which may
run through up to five further frames. The window plans hold six frames of a
window, so ``WINDOW_CAPACITY`` refuses a discovery window that would touch a
seventh, and a directed ranging window touches at most three. Its slice of a frame ``g`` is the part
of that range inside ``g``, taken relative to word 0 of ``g``. A frame holds at
most two slices: the tail of a window opened in an earlier frame, which
starts at word 0, and the slice of the window that opens in it. Windows of one
channel never overlap.

==============  ===================================  ======================
Kind            Start and length                     ``onu`` of the record
==============  ===================================  ======================
discovery       ``DISCOVERY_WINDOW``,                0
                ``DISCOVERY_LENGTH``
directed        ``RANGING_WINDOW`` offset and        the ranged ONU
ranging         length
==============  ===================================  ======================

Planning
  At the build of frame ``T``, each channel plans at most one window, which
  opens in ``P = T + 16``. It is a discovery window when discovery is enabled
  and ``P`` is at or after the channel's next discovery frame, and otherwise a
  directed ranging window for the oldest unplanned request in the channel's
  ranging queue. The plan sees only the requests whose ``RANGING`` write was
  accepted before the build start of ``T`` and that are unplanned then, so a
  request written at or after the build start waits for the next build.
  A window of length 0 is never planned, and a discovery
  window that is due with ``DISCOVERY_LENGTH`` 0 leaves the build without a
  plan, so no directed ranging window is planned in its place. The first discovery
  frame is the first frame planned by a build that restarts the frame count,
  and the first frame planned with discovery enabled by a commit. When a
  discovery window is planned to open in ``P``, the next discovery frame is
  ``P + period`` (a period of 0 counts as 1).

  The plan of ``P`` uses the shadowed tables and registers in force at ``P``.
  These are the committed ones when ``P`` is at or after the ``E`` of an
  accepted commit, so the builds of ``E - 16`` to ``E - 1`` plan their windows
  on the new tables, and the active ones otherwise (see Commit).
  ``DRIFT_MARGIN`` is taken as it is at planning.

Waiting
  When the candidate would start before the end of the channel's last planned
  window, nothing is planned at this build and the candidate is tried again
  at the next one. This is not a deferral.

  When the candidate or the channel's last planned window is a directed
  ranging window, the candidate also waits while ``P`` is below ``g + 5``,
  where ``g`` is the last frame that the last planned window touches. The 4
  frames in between hold no slice, so every phase of any service interval
  that ``WINDOW_CAPACITY`` accepts beside a window, at most 4, is served
  between two windows. A discovery window that waits moves the next
  discovery frame with it. A discovery window is chosen over a directed one
  whenever it is due, so while discovery is enabled with a period below the
  frames a discovery window touches plus 5, no directed ranging window is
  planned.

Deferral
  The candidate meets a fronthaul entry of the channel's periodic table in
  force at ``P`` when the entry occurs in some frame ``g`` whose footprint
  ``[g * 48600 + offset - pre, g * 48600 + offset + length + m)`` overlaps the
  window's range (``pre`` and ``m`` as in the reserved list, for the profile
  of the entry's ONU in the tables in force at ``P``). A candidate that
  meets one is deferred while the channel's deferrals since its last planned
  window are fewer than ``DISCOVERY.max_deferral``: nothing is planned, ``WINDOW_DEFERRED`` counts it,
  ``EVT_WINDOW_DEFERRED`` is raised, and the next build tries again one frame
  later. Otherwise the window is planned anyway, forced, and ``WINDOW_FORCED``
  counts it with ``EVT_WINDOW_FORCED``. Every frame a window covers lies
  beyond the booking horizon when it is planned, so no booking exists there
  yet. Occurrences under its slices are suspended by placement and blocked by
  cooperative admission.

Directed ranging requests
  Each channel keeps up to 16 requests in the order of their ``RANGING``
  writes. A request planned into frame ``P`` is marked planned and stays in
  the queue. When the map of ``P`` commits as a normal map, the request leaves
  the queue. When it commits as a fallback map or is lost, the request loses
  its mark and ``EVT_RANGING_REQUEUED`` is raised, so it is again the oldest
  unplanned request. A timeline restart, and a build that restarts the frame
  count, clear every mark, raising the event for each marked request, forget
  every planned window and make the next planned frame a discovery frame.
  Admission keeps the slices of the windows that a build restarting the frame
  count forgets, and blocks the occurrences under them until their frames
  pass. A timeline restart clears them. The window counters are cleared only
  by a core reset.

A queue loses no assured service to a slice. The refill and assured pass
does not serve a queue in a frame that holds a slice on its home channel.
It serves the words of those frames in advance at the queue's last service
before the window and again, from the allowance kept, at its first service
after it (see Allocation).

Cooperative requests
--------------------

A request is checked in this order, and the first failing check gives the
reason of its verdict: ``MALFORMED``, ``UNKNOWN_QUEUE``, ``TIME_INVALID``,
``TIME_STEPPED``, ``DEADLINE_PAST``, ``BEYOND_HORIZON``, ``RATE_EXCEEDED``,
then the occurrence choice. A request in flight when the blocked bits change
may be rejected with ``BLOCKING_CHANGED`` instead of the occurrence choice, as
described below. The ``reason`` field of the verdict carries these codes
(``verdict_reason_e``, each name with the prefix ``REASON_``).

====  ====================  ======================================================
Code  Reason                Cause
====  ====================  ======================================================
0     ``ADMITTED``          booked
1     ``UNKNOWN_QUEUE``     no fronthaul entry of the queue on any channel
2     ``MALFORMED``         bad ``tlast``, reserved bits, nanoseconds out of
                            range, zero bytes
3     ``TIME_INVALID``      no valid time snapshot, or a timeline restart while
                            the request was converted
4     ``TIME_STEPPED``      a step, load or slew is crossing, or a snapshot with a
                            new step count landed while the request was converted
5     ``DEADLINE_PAST``     the deadline lies before the snapshot's time of day,
                            or the occurrence choice
6     ``BEYOND_HORIZON``    the deadline is more than ``2^31`` ns away
7     ``NO_ROOM``           the occurrence choice
8     ``BLOCKED``           the occurrence choice
9     ``RATE_EXCEEDED``     the credit mirror check
10    ``BLOCKING_CHANGED``  a change of the blocked bits
====  ====================  ======================================================

The deadline becomes a receiver word with the latest snapshot. Let ``delta``
be the deadline less the snapshot's time of day in ns, with the seconds taken
as the signed 32-bit difference of their low 32 bits, ``k =
WORDS_PER_NS_Q32`` = 0x63886595 (0.3888 * 2^32, rounded) and ``r = (trim * k)
>>> 32``. The word count is ``(delta * (k - ((k * r) >>> 32))) >> 32``, and
the deadline word is the snapshot's frame and word plus that count less
``FRONTHAUL_MARGIN``. The request needs ``ceil(bytes / 8)`` words.

A periodic table may give fronthaul entries to at most ``FH_QUEUES`` queues
over both channels, and at most ``FH_REGIONS_PER_QUEUE`` fronthaul entries to
one queue on a channel. A table past either limit is not allowed.

The candidate occurrences are those of the queue's fronthaul entries on every
channel, in frames after both the channel's seal pointer and the receiver
frame, at most 15 frames after the seal pointer and at most
``BOOKING_HORIZON`` frames after the receiver frame. The seal
pointer is the frame of the channel's last sealed map, so it stays while ticks
find the block disabled. A channel has no seal pointer, and no frame is open
for booking on it, from a reset or a timeline restart until its first map is
sealed. Bookings of a frame that a stop leaves unbuilt count as deadline
misses, one per booked occurrence, when the first map after the stop is
sealed. Until then admission can still book such a frame while it lies after
the receiver frame.

An occurrence with ``B`` words booked fits a request of ``w`` words when ``B +
w`` is at most its length and word ``offset + B + w`` of its frame is at or
before the deadline word. The latest occurrence that fits and is not blocked
is booked, and its words become ``B + w``. An occurrence is blocked when its
footprint, taken with the overhead of its ONU's profile as in the reserved
list, meets a quiet slice planned on its channel, compared with the slices of
the frames it touches as placement does. It is also blocked while its ONU is
held on its channel by a large EqD move (see Equalization). Between two
occurrences in the same frame and at the same offset, channel 0 wins. When
none fits the reason is ``BLOCKED`` if only blocked occurrences would fit,
``NO_ROOM`` if in some occurrence the request's words would end by the
deadline word (``offset + B + w`` at or before it), and ``DEADLINE_PAST``
otherwise. A request whose chosen frame is sealed in the same cycle is tried
once more. The verdict of an admitted request gives the first word of its own
words in the occurrence as ``start_word``, which is ``offset + B``. The
occurrence itself starts at ``offset``.

Each fronthaul queue keeps a credit mirror, the general credit after its last
final sweep, and an outstanding count of admitted words not yet debited. A
request is rejected with ``RATE_EXCEEDED`` when the mirror less the
outstanding count is below ``w``. Sealed words are debited in the next final
sweep. They leave the outstanding count in the cycle in which the mirror takes
the credit after that debit, so the check never counts them as free.

The mirror and the counts belong to the queue, not to its slot. A queue that
takes a slot at a commit starts with the general credit after its last final
sweep as its mirror, whatever its tier was then, or with 0 when no final sweep
has run since reset. A queue that loses its slot at a commit keeps its counts.
Its sealed words, also those of a frame built before the swap and sealed
after it, are debited from its own bucket at its next final sweep, and the
words of its dropped bookings leave its own outstanding count.

Three core clock cycles of a request matter to a test at the ports.

===========  ===============================================================
Cycle        Definition
===========  ===============================================================
arrival      The cycle in which the request's last beat is transferred on
             ``s_coop``. For a well-formed request this is its second beat.
insertion    The cycle in which an admitted request's booking is written to
             the booking store. From the next cycle on, the placeholder lookup
             of the booked occurrence returns the new length, so the map of
             that frame carries the booking.
verdict      The first cycle in which ``m_verdict_tvalid`` is high with the
             request's verdict beat on ``m_verdict_tdata``.
===========  ===============================================================

The verdict cycle is at most 64 cycles after arrival, not counting the
cycles in which ``m_verdict_tvalid`` is high and ``m_verdict_tready`` is low.
While the verdict port is always ready this is a plain bound of 64 cycles.
An admitted request is inserted in an earlier cycle than its verdict cycle,
and insertion never waits for ``m_verdict_tready``. A test can therefore
bound the insertion delay, which must stay within 2,000 cycles of arrival, by
the verdict delay.

The occurrence choice of a request is made in one cycle, its choice cycle.
For an admitted request this is its insertion cycle. When no other verdict
waits in the verdict buffer, the verdict cycle is two cycles after the choice
cycle. A request whose chosen frame is sealed in its choice cycle is tried
once more and gets a later choice cycle.

Requests in flight when the blocked bits change
  The blocked bits of the occurrences change in three ways. The cooperative
  path takes a new ``DRIFT_MARGIN`` value at the first frame tick after the
  write, as every other register, and a write of the value already in force
  changes nothing. A quiet slice planned in frame ``f`` changes them when
  ``f`` lies from the receiver frame up to 17 frames after it, because the
  footprints of the frames ``f - 1`` to ``f + 1`` are compared with it. Plans
  normally lie further ahead. A hold of an ONU by a large EqD move begins or
  ends at a build (see Equalization). The cycle in which the change reaches
  the cooperative path is the change cycle.

  Every request that arrived at or before the change cycle and whose choice
  cycle comes after it is rejected with ``BLOCKING_CHANGED`` in place of the
  occurrence choice. A request that fails an earlier check keeps that check's
  reason. A request whose choice cycle is at or before the change cycle keeps
  the outcome of the blocked bits from before the change. From the cycle
  after the change cycle, the request port takes no beat until the blocked
  bits of the 16 frames after the receiver frame follow the change, at most
  2,000 cycles later. Every request that arrives after the change cycle is
  therefore judged against the new margin and slices. While no queue has a
  fronthaul entry, every request is rejected as ``UNKNOWN_QUEUE`` and the
  port stays open. The DU may send a request rejected with
  ``BLOCKING_CHANGED`` again.

  A booking written at or before the change cycle stays. When its occurrence
  then meets a quiet slice, placement suspends the occurrence as the reserved
  list describes, so no admitted booking lands under a slice.

A first beat with ``tlast`` high is a whole request and arrives with that beat.
A second beat with ``tlast`` low also ends the request. It arrives with that
beat and is rejected as ``MALFORMED``, and the beats after it up to and
including the next beat with ``tlast`` high are dropped without a verdict.
