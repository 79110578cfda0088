Design review findings
======================

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each finding below was worked through a
concrete case, and the plan was changed. A second reading of the plan, with
the same rules, gave the findings S1 to S6. The redesign of quiet windows
that S4 and S5 called for was read once more by a reviewer with only the
requirements and the plan, who worked cases through it and found W1 to W5.
T1 was found by a top-level test that failed on the RTL. T2 and T3 were known
issues, and their tests failed on the unfixed design. T4 was found by reading
the RTL against the Equalization section of the interface specification. T5
was a known issue, and its tests failed on the unfixed design. C1
and C2 were found by reading the commit checks against the window plans and
the service interval. C3 was found by tracing a failing top-level test
through the reference model, and E1 is its fix. C4 was found by counting what placement and the
allocator spend in a service frame against the words condition. F1 to F7 were
found by directed runs of the unfixed design and by reading its RTL against
the interface specification and the sign-off rules. F8 to F10 were found by
directed runs of the unfixed design. F11 was found by ``make synth``, F12
and F13 by directed runs, F14 by reading the RTL, and F15 by the top-level
test ``frame_wrap``.
The last column names the test or
run that would fail on the unfixed design. A finding whose test does not exist
yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The last burst of frame T runs past word 48,599 into a fixed grant or
       quiet window at the start of T + 1, because the reserved list of T held
       only T's own items. Two periodic entries that overlap across the frame
       boundary also pass a check that looks inside one frame.
     - high
     - The reserved list of T ends at the build limit taken from the head
       items of T + 1. The periodic commit check compares footprints across
       the boundary and against the carried tail.
     - unit-plc (bursts spanning into fixed entries and windows of the next
       frame, carried tails, commit checks across the boundary); unit-model
       (a footprint that starts before word 0 against the end of the frame
       before); top ``load`` (full backlog and fixed entries in every
       frame), also with ``+frame_start`` (a fixed entry at word 0 of even
       frames, whose footprint starts in the frame before, and discovery
       windows at word 0); top ``window_assured`` with windows at word 0;
       top ``commit_wrap`` (periodic entries that overlap across the
       boundary) and ``commit_crossing`` (a new entry under a carried tail)
   * - R2
     - A queue with fixed 50, assured 50 and maximum 120 words per frame
       loses 30 words of credit per frame, because fixed words were debited
       twice.
     - high
     - The final sweep is the only debit. Fixed grants spend a fixed credit
       of their own.
     - top ``assured`` (a queue of fixed 50, assured 50 and maximum 120
       words beside fixed plus assured queues, assured rate measured over 64
       frames by ``make assured`` and over a shorter run in ``make test``);
       unit-dba, unit-sla
   * - R3
     - A fronthaul queue books its whole allowance again every frame, because
       its credit mirror ignores bookings not yet debited.
     - high
     - An outstanding count of admitted words per fronthaul queue is taken
       off the mirror at admission.
     - top ``coop_rate`` (booking far ahead until rate exceeded, credit checker on); unit-cts
   * - R4
     - An ONU whose fiber delay crosses a word arrives one word late into the
       next burst's guard for the filter count plus L frames, with its strobes
       on the old word.
     - high
     - Every footprint carries a drift margin on each side. The receiver
       control tracks each ONU's residual and moves its strobes and window.
     - top ``drift`` (drift margin 1, collisions judged on actual arrivals, strobe errors counted); unit-brx
   * - R5
     - Booking tries candidate occurrences one at a time in a RAM and misses
       the 64-cycle verdict when only the earliest of 20 occurrences has room.
     - high
     - The booking store is banked by region, one read returns every
       occurrence, and a priority encoder picks the latest feasible one.
     - top ``coop_latency`` (every occurrence but the earliest full, back-to-back requests, verdict latency measured on every request); unit-cts
   * - R6
     - A queue whose grant was dropped by a fallback map keeps its words in
       flight forever, so its demand stays zero. A lost arrival record does
       the same.
     - high
     - Dropped grants are refunded. Words in flight are cleared and counted
       once the receiver is two frames past the last grant frame.
     - top ``stall`` (fallback, lost frame, queue served again); unit-map; unit-rpt (two frames past the last grant)
   * - R7
     - After a word reset the frame counter restarts at zero while the core
       holds frame numbers near 500,000, so every report is stale.
     - high
     - The core treats the restart as a new timeline and clears every
       frame-stamped state.
     - top ``resets`` (word reset alone in mid-traffic, a queue served again
       after it, and with ``+reset_drift`` a drifting ONU whose EqD update
       is still before its effective frame at the reset, then gets its next
       update on the new timeline); top ``coop_reset`` (word reset with
       bookings open, each counted as a miss, bookings resume); unit-rpt
       (frame-stamped state cleared in mid-traffic); unit-rng (restarts
       against the model, one in the cycle after a commit of EqD updates)
   * - R8
     - Changing the map lead from 4 to 2 builds two frames twice, and from 2
       to 8 skips six frames.
     - high
     - A next-frame counter advances by one per build. The lead can change
       only while building is disabled.
     - top ``registers`` (map lead refused while enabled, changed while disabled); unit-regs (next-frame counter)
   * - R9
     - A time step stays invisible to the cooperative path until the next
       frame boundary, so a request is converted 400 us late.
     - medium
     - A snapshot is latched after every load, step or slew start, and
       requests are rejected with "time stepped" while it crosses.
     - top ``coop_step`` on both builds (step during a request); unit-cts; unit-tod (snapshot in the cycle after a step)
   * - R10
     - A dynamic burst appended to a fixed grant inside the cursor stream can
       overlap bursts already placed and break start-word order.
     - high
     - Appends are decided in their own pass before the cursor runs, and the
       cursor reads the grant words a second time.
     - unit-plc (fixed and dynamic grants of one ONU); top ``load`` (map order and overlap)
   * - R11
     - An ONU whose fixed grant crosses every frame boundary never gets its
       EqD update, because updates waited for a frame without a carried tail.
     - high
     - Updates take effect at the first frame not yet built. An update larger
       than the guard blocks the ONU for its effective frame.
     - top ``drift`` (an ONU whose fixed grant spans the frame boundary); unit-rng
   * - R12
     - An assured allocation of 781 words never fits a 700-word gap, because
       splits were allowed only between allocations.
     - high
     - A burst can be split at any word into two records of the same queue,
       and capacity reserves one overhead per gap.
     - unit-plc (gaps shorter than one allocation); top ``assured`` (a queue split across gaps)
   * - S1
     - An ONU with no periodic entry and no backlog is never granted, so it
       cannot report new traffic, and its drift is no longer tracked.
     - high
     - A queue not granted for ``REPORT_POLL`` frames receives a poll grant
       in the assured pass, counted in capacity and credit.
     - unit-dba (poll builds); top ``poll`` (an idle ONU polled every 4
       frames reports, returns to service and gets its EqD update, with drift
       scaled to one word per 40 frames so the run fits CI)
   * - S2
     - With 1,024 backlogged assured queues and 512 grant records per map,
       queues 512 to 1,023 are never reached by an assured pass that always
       starts at queue 0.
     - high
     - The assured pass starts where the previous one ran out of capacity
       or slots, and refunds return assured allowance. The rotating start
       pointer alone served queues every 2 or 3 frames, which missed the
       assured-rate target by up to 27 words. Queues are now served on a
       constant service interval chosen by the commit checks, so that every
       queue of a phase finds a grant record.
     - unit-dba (tight slots move the assured start pointer, service
       interval); top ``assured_all`` (1,024 backlogged assured queues whose
       maximum rate and burst size equal their assured rate, every 8-frame
       span measured, on both builds)
   * - S3
     - A map declared lost has its last beat accepted after the tick. The
       framer holds a complete map, but the receiver control has no records
       for it.
     - high
     - An abort record for the frame always follows the held beat, even one
       that completed the map.
     - unit-map (abort after a held last beat at the tick); top ``stall``
   * - S4
     - Two new ONUs 20 km apart answer one discovery grant 77,760 words
       apart, beyond a window of at most one frame.
     - high
     - Windows are up to 291,600 words (six frames) long, kept as quiet
       slices of every frame they cover, and the receiver keeps a window open
       across frame boundaries.
     - unit-rng (windows of one, two, six and seven frames); unit-brx
       (windows across frames); top ``discovery_spread``
   * - S5
     - A commit adds a fronthaul region under a quiet window that was planned
       earlier. The region is booked and its grant would be sent inside the
       window.
     - high
     - Admission judges every occurrence against the planned slices, so a
       region added later is blocked, and placement suspends it. A commit
       takes effect at frame ``E``, which no booking or build has reached
       when it is accepted, and admission stays closed from ``E`` until the
       swap. A commit that moves a booked region therefore keeps the
       bookings before ``E`` at the old offset and books the new offset from
       ``E`` on.
     - unit-cts (slices planned before the region, no booking at or after
       ``E`` until the swap, requests deciding around the acceptance and the
       swap); top ``commit_region`` (a region added under planned windows, a
       booked region moved)
   * - S6
     - Dynamic grants spend the credit that a periodic fixed grant of 800
       words every 8 frames needs, so the final sweep overdraws the bucket.
     - high
     - Fixed grants spend a fixed credit refilled by the fixed rate and set to
       the burst size at commit.
     - unit-sla and unit-dba (fixed credit refill and debit); top
       ``fixed_credit`` (800 words every 8 frames with assured 50 and maximum
       200, granted words within both credits, assured rate over every 8
       frames)
   * - W1
     - A fronthaul region at offset 48,100, 1,200 words long, has a footprint
       that runs into the next frame, where a window starts at word 200. It
       was admitted and then dropped by placement.
     - high
     - Every footprint is judged against the slices of every frame it
       touches, by the planner, by placement and by admission alike.
     - unit-rng, unit-plc and unit-cts (footprints across the boundary both
       ways); top ``window_boundary``
   * - W2
     - An old fixed entry's footprint carries into frame ``E`` and the new
       table adds an entry under it. Both tables pass their own checks and
       two ONUs collide.
     - high
     - Commits take effect at frame ``E`` for every shadowed table and
       register. The build of ``E - 1`` takes its head items of ``E`` from
       the new tables, and ``CARRIED_TAIL`` compares the new entries of
       ``E`` with the old entries of ``E - 1``.
     - unit-regs (commit at frame ``E``, checks that straddle a tick);
       unit-plc (head of ``E`` from the new tables in the build of ``E - 1``,
       carried tail check); top ``commit_crossing`` on both builds (a new
       entry under the tail of an old entry that crosses into ``E`` and a new
       entry whose footprint reaches back over an old entry at the end of
       ``E - 1``, both refused, then an accepted entry checked on actual
       arrivals)
   * - W3
     - A profile commit moves a booked occurrence's footprint into a slice,
       and a service commit applies 17 frames before the periodic entry it
       matches is removed.
     - high
     - Every shadowed table and register takes effect at frame ``E``
       together. The committed bank stays locked to host writes until the
       tick that builds ``E``, and admission stays closed from ``E`` until
       the swap at that tick. The window planner plans ``E`` to ``E + 15``
       on the committed fronthaul entries and register values.
     - unit-regs (writes while a commit is pending); unit-cts; unit-rng
       (windows of ``E`` to ``E + 15`` deferred around an entry that the
       commit adds); top
       ``commit_profile`` (a preamble raised under open bookings, fixed and
       maximum rate lowered with their fixed entry in one commit, credit
       checked); top ``commit_region`` (a booked region moved)
   * - W4
     - A directed ranging request planned into a frame whose map falls back
       or is lost is never ranged.
     - medium
     - A planned request stays queued until a normal map with its window
       commits and returns to the head with an event otherwise. A full queue
       refuses the write with ``SLVERR``.
     - unit-rng (requeue after fallback, lost map and restart); unit-regs
       (``SLVERR`` when full, back-to-back writes); top ``ranging_requeue`` and
       ``ranging_queue``
   * - W5
     - A 77,760-word discovery window quiets a whole frame, and a queue with a
       4,000-word cap gets 28,000 of 32,000 assured words over 8 frames.
     - high
     - Assured queues are served on a service interval of 1, 2, 4 or 8
       frames, each in the frames of its phase, with caps of the interval
       times the burst size. A queue whose service frames fall under a
       slice is served their words in advance at its last service before
       the window and pays them again at its first service after it, so
       every 8-frame span holds its services. The commit check refuses a
       discovery length and cadence, or an assured queue's rate and burst
       size, for which this cannot hold. The first fix, a carry of the
       words lost under a slice, met the target only when the window period
       divided 8 and let the carry climb, and was replaced.
     - unit-dba and unit-sla (service interval, advance service,
       ``WINDOW_CAPACITY``); top ``window_assured`` with window periods of
       3, 5, 7, 9 and 16 frames, and ``assured_all``
       at 1,024 queues
   * - T1
     - Changing the map lead from 4 to 2 after one disabled tick restarts the
       count at ``R + L`` and builds a sealed frame again.
     - high
     - The first build after a stop goes on from the frame after the last
       one built while that frame lies at or after ``R + L``. The sequencer
       asserts that no build is of a frame at or before the last one built
       since the timeline restart.
     - top ``map_lead`` with ``+lead_disabled_ticks=1`` on both builds;
       unit-regs (map lead change, with fewer, as many and more disabled
       ticks than the lead moves, and a commit on the kept count)
   * - C1
     - A discovery window of 291,600 words at word 10,000 touches seven
       frames, while the window plans, the slices of ``elw_cts``, the
       receiver's window length check and the frame reach of the plan
       tables are sized for six. ``WINDOW_CAPACITY`` accepted it at a
       service interval of 1.
     - high
     - ``WINDOW_CAPACITY`` refuses a discovery window that touches more
       than six frames, before its other conditions. A directed ranging
       window is at most 65,535 words long and touches at most three.
     - unit-sla and unit-model (six frames to the last word, seven frames
       at intervals 1 and 2); top ``window_assured`` with windows of six
       frames at word 10,000 on both builds, refused and then measured at
       the longest length that fits
   * - C2
     - A host that numbers four queues per ONU with the assured queue first
       puts every assured queue into phase 0, because a queue's phase was
       its index modulo ``k``. 256 assured queues of 45 words at ``k = 4``
       then need 4 * 3 * 11,520 words of one frame beside one-frame
       windows, and ``WINDOW_CAPACITY`` refuses windows that fit when the
       queues are spread.
     - medium
     - The commit checks rank the assured queues and the other served
       entries separately in index order. The assured ranks fill the phases
       from the first and the others from the last, and the phases swap with
       the tables. ``k`` is chosen on these phases, so ``N(c, k, p) + 2 *
       U(c)`` stays within ``MAX_GRANTS``.
     - unit-sla (phases returned with each bucket response, intervals on the
       new phases); top ``load`` with ``+assured_spans`` on both builds,
       which checks that phases by index would refuse its windows and that
       the commit is accepted. Its assured rate over every 8-frame span
       fails on both builds and is a listed known issue. The test lowers
       the assured rate to what the whole ``WINDOW_CAPACITY`` count takes,
       and judges phases by index with the model's count of that check
   * - C4
     - 512 assured queues of 29 words on one channel at ``k = 1`` beside
       one-frame discovery windows need 3 * 14,848 = 44,544 payload words
       in the service frame before a window, and a payload-only count
       accepts them. With 30 overhead words per queue and an 8,192-word
       tail from the frame before, that frame needs 68,096 words, so the
       queues at the end of the pass can fall short. Directed ranging
       windows and ``REPORT_POLL`` grants were not counted at all.
     - high
     - The words condition of ``WINDOW_CAPACITY`` counts the overheads of
       the granted queues, the poll grants, the periodic footprints of a
       frame with one gap overhead each, the carried tail and an early
       footprint of the next frame. ``J`` covers directed ranging windows,
       which keep 4 free frames from every other window. ``REPORT_POLL``
       is shadowed.
     - unit-sla, unit-plc, unit-rng and unit-regs (each new term just inside
       and just past its limit, the spacing of directed windows, the
       shadowed poll register); unit-model (each term, the spacing); top
       ``window_capacity`` on both builds (every service frame filled to
       48,600 words with 0 short spans, one word past each term refused, the
       poll register locked while a commit is pending)
   * - T2
     - A word reset right after the last beat of a map stops its replay at the
       first expected arrival, and the restart then drops the rest of the
       scan. The granted bytes of the map's later records are never counted,
       and a fallback's dropped grants are never refunded, while the reference
       model counts and refunds the whole map.
     - medium
     - A restart no longer ends a scan. Scans asked for before it finish on
       stale buffers, which send granted bytes and refunds but no expected
       arrival or lost booking.
     - top ``replay_restart`` on both builds (a restart in the replay of a
       normal map and of a fallback map, granted bytes read back and maps
       after the restart compared with the model)
   * - T3
     - Building stops after frame ``X``, whose last burst runs past the frame
       end, the lead drops by more ticks than stay disabled, and a commit made
       while building is disabled moves a fixed entry into the first words of
       the frame. The commit swaps at a disabled tick and the next build keeps
       the count, so frame ``X + 1`` is built on the new tables with the tail
       of ``X``, which was placed against the old tables. ``CARRIED_TAIL``
       compares the new tables with the old ones only at ``E``.
     - high
     - The first build after a swap at a tick that stops building skips the
       frame after the last one built.
     - top ``map_lead`` with ``+lead_carried_tail`` on both builds
   * - T4
     - The host writes a new EqD for an ONU whose fronthaul occurrences the DU
       keeps booked, and the move exceeds the profile's guard. Placement drops
       the ONU's fixed entries in the frame the update blocks, but the
       booked fronthaul placeholder stays in the map, and its burst arrives
       on the new EqD beside bursts placed on the old one.
     - high
     - A large move of an ONU with a fronthaul entry holds the ONU at
       admission until its map commits. When bookings may exist, the update
       waits until the first frame past the booking horizon of its hold, so
       the blocked frame never holds a booking of the ONU.
     - top ``eqd_fronthaul`` on both builds (a host write and a filter update,
       each a large move under a profile without guard, while the DU books
       the ONUs' occurrences in the frames ahead); unit-rng (a hold taken at
       once, a held update released, builds stopped behind a hold); unit-cts
       (occurrences of a held ONU refused as ``BLOCKED``)
   * - T5
     - The framer takes the last beat of a map in the very cycle in which the
       core sees a timeline restart. The core drops the map as if the restart
       had come first, so its EqD updates are neither written nor raised as
       events, its granted bytes are not counted and a fallback's dropped
       grants are not refunded, while the ONUs receive the map. A last beat the framer takes after the restart is dropped the
       same way, and a fallback taken then still raises ``EVT_MAP_FALLBACK``.
     - medium
     - A last beat taken in the restart cycle commits its map. The emitter
       asks for its scan in that cycle, the replay keeps the scan stale, and
       ``elw_rng`` keeps its list in flight for one more cycle to take the
       registered commit. A map whose last beat comes after the restart is
       not committed and is followed by an abort, and ``EVT_MAP_FALLBACK``
       is raised when a fallback commits, not at its header.
       ``map_emitter_busy`` allows ``MAX_GRANTS`` + 8 cycles within a
       fallback, which skips one dropped record a cycle.
     - top ``restart_lastbeat`` on both builds (last beat one cycle before,
       in and one cycle after the restart cycle, for normal maps with and
       without EqD updates and for fallbacks); top ``refund_first_sweep`` on
       both builds (refunds of a replay cut by a restart against the first
       sweep with building enabled, word resets of 1 to 256 words); unit-map
       (``EVT_MAP_FALLBACK`` only from a committed fallback)
   * - C3
     - The host writes the EqD of 256 ONUs before building. The writes take
       effect eight a frame on each channel, and each move is above the
       guard, so each ONU is blocked for one frame. An assured queue whose
       service falls in that frame gets nothing, and its next service comes
       ``k`` frames later. At ``k = 4`` with a window every 5 frames, queues
       544 and 560 are blocked in frame 24, frame 28 holds a window, and
       they get no words in frames 21 to 28.
     - medium
     - See E1. Serving the queue in the frame after the blocked one would
       still leave, at ``k = 4`` with a window in its next service frame, a
       span that holds only seven frames of allowance.
     - top ``load`` with ``+assured_spans`` on both builds (fails, listed
       known issue); with ``+assured_settled`` it measures from the frame
       after the last EqD move
   * - E1
     - As C3. A large move blocks its ONU in a service frame of an assured
       queue, and the next service of that queue falls under a window.
     - medium
     - An assured hold keeps such a move out of ``T`` and makes it in
       ``T + k``, and the allocator serves the held ONU's in-phase assured
       queues at ``T`` with the advance of one quiet frame. The hold is not
       taken at ``k = 8``, when ``T`` or ``T + 2k`` holds a slice, when an
       earlier update blocks the ONU or when ``MAX_EQD_PER_FRAME`` holds are
       kept. Retried updates are never held.
     - unit-rng (a hold taken, holds not taken for a slice in ``T + 2k`` and
       for the limit, holds dropped by a timeline restart); unit-dba (the
       advance of a held ONU); unit-sla (the assured phases of each ONU);
       top ``load`` with ``+assured_spans`` on both builds
   * - F1
     - A word reset alone comes about 1,000 core cycles after the tick that
       started a build. Placement drops the cut build at the restart, but the
       allocator runs it on into the final sweep and waits there for ever on
       records that nobody reads, so every later frame overruns and is lost.
       A reset within about 300 cycles of the tick lets the cut build take
       the budget of the new timeline's first build.
     - high
     - A restart aborts the allocator's build at once in every phase,
       flushes its pipelines and sweep FIFOs and ignores a budget pulse of
       the restart cycle. A clear then resets deficits, last grant frames,
       start pointers and buckets, and keeps the refunds not yet netted.
     - top ``restart_build`` on both builds (word resets from 5 to 2,500
       core cycles after the tick, maps of each new timeline against the
       model, no overrun); unit-dba (a restart in each phase of a build);
       unit-sla (the bucket reset)
   * - F2
     - The host writes the EqD of all 256 ONUs of a channel and then a
       second value to some of them before the first ones have taken effect.
       Every write is answered OKAY, but only the first 256 updates are
       queued and sent.
     - high
     - A write that finds the host update queue full is refused with
       ``SLVERR`` and changes nothing. The queue holds ``EQD_QUEUE_DEPTH``
       updates that no build has taken.
     - top ``eqd_queue`` on both builds; unit-rng (a full queue, refusals,
       every queued update sent)
   * - F3
     - A reset of one domain alone. The crossings reset both sides from the
       AND of the two pins, so the running side's pointers, valid, ready and
       pulse flops change between its clock edges, and the receiver table or
       the replay can take half a record.
     - high
     - Each pin resets only its own side. A reset handshake passes each
       reset to the other side through two-flop synchronizers as a flush at
       that side's edges, neither side runs until both are done, and the
       pointers cross through three flops so that a partner stops before a
       reset pointer reaches its compare.
     - unit-cdc (each reset alone in mid-traffic at random phases and
       lengths, short pulses included) with a monitor of the crossing
       outputs bound into every top-level run; top ``reset_replay`` on both
       builds; proofs ``fifo`` and ``bundle`` with each reset free
   * - F4
     - A timeline restart while bookings lie in frames whose maps are built
       but have not arrived. The restart counts deadline misses only for
       unsealed frames, so 11 of 13 booked occurrences are counted.
     - medium
     - Admission keeps the booked regions of the last ``MAX_LEAD`` sealed
       frames per channel, and the restart counts those after the receiver
       frame as well, except bookings already counted as lost.
     - top ``restart_deadline`` on both builds; unit-cts (a restart with
       sealed bookings and a loss racing the seal)
   * - F5
     - A fronthaul request decided while the final sweep runs. The sealed
       words leave the outstanding count some cycles before the mirror takes
       the swept credit, so the rate check sees them as free and admits
       words beyond the credit.
     - high
     - The sealed words leave the outstanding count in the cycle in which
       the mirror takes the credit after their debit.
     - top ``coop_sweep`` on both builds; unit-cts (requests decided between
       the debit and the credit)
   * - F6
     - Reads and writes of 0x2808 to 0x2BFC answer as ONU statistics,
       reserved bits of periodic and service entries read back as written,
       and the fronthaul queue table shows a slot's valid bit in bit 10.
     - low
     - The ONU statistics window ends at its 258th entry, the tables store no
       reserved bits, and the valid bit reads in bit 31.
     - top ``register_readback`` and ``fronthaul_table`` on both builds;
       unit-regs, unit-sla, unit-plc and unit-cts
   * - F7
     - A layout whose hold slack at the slow corner or setup slack at the
       fast corner is negative passes ``make pnr``, and no layout run times
       the recovery and removal of the synchronized resets.
     - medium
     - ``make pnr`` judges setup and hold at both corners on every clock and
       fails a run whose report lacks one. The layout runs time recovery and
       removal from the reset synchronizers and the reset ports.
     - ``make pnr`` of ``elw_expect_fifo``, ``elw_rx_fifo`` and ``elw_tod``
   * - F8
     - The host commits within about 1,000 core cycles of power-up, or while a
       timeline restart waits for bucket requests in flight. The commit check
       request meets the restart's bucket reset, and ``COMMIT_STATUS`` reads
       ``COMMIT_PENDING`` for ever, with every later commit and shadowed table
       write refused.
     - high
     - A check waits behind a swap or a restart and leaves its pending state
       only in the cycle in which the service unit begins it.
     - top ``commit_powerup`` on both builds; unit-sla (a check during the
       clear sweep with a restart, a check meeting a restart with bucket
       requests in flight)
   * - F9
     - All 64 fronthaul slots in use, and a commit gives the slot of queue A,
       whose bookings lie in sealed frames, to queue B. A timeline restart, or
       a fallback or lost map of such a frame, counts A's bookings for B.
     - medium
     - Admission keeps, for the last commits that gave a slot to another
       queue, the queue that held each slot before, and counts a dropped or
       lost booking for the queue that held its slot in the booking's frame.
     - top ``restart_slot`` on both builds; unit-cts (a slot given away once
       and twice within the sealed frames, a lost booking after the change)
   * - F10
     - A fallback or lost map with more than four fronthaul records with
       bookings. The events and deadline-miss counts of the records past the
       fourth are dropped, and so are misses that meet a busy counter port.
     - medium
     - The replay holds each lost booking until admission takes it, a
       deadline miss is raised only when the counter FIFO has room, and a
       deadline during the placeholder lookups defers the remaining lookups
       until the map's outcome is settled.
     - top ``fallback_bookings`` on both builds; unit-map (maps of over 40
       booked records falling back or lost, a deadline during slow lookups);
       unit-cts (40 lost bookings on one and on both channels)
   * - F11
     - The dual build misses core clock setup by 127.9 ps at the address and
       enable pins of the map buffer macros. The timeline restart clears the
       frame status, and the status chose whether the emitter issued its
       buffer read while it ran the placeholder lookups.
     - high
     - The emitter issues its buffer reads whatever the frame status, which
       chooses only the next state. A resumed lookup reads its entry again.
     - ``make synth`` of the dual build
   * - F12
     - A deadline during the placeholder lookups turns a map into a fallback,
       the framer takes it, and a timeline restart follows within about 200
       core cycles. The placeholders not yet looked up are passed over and a
       lost booking held by the replay is dropped, so up to all 16
       ``EVT_BOOKING_LOST`` events are missing and the dropped records' words
       later count as lost words in flight.
     - high
     - The lookups of a settled map go on across the restart, the replay
       keeps its held lost booking, and the restart sweep of the booking store
       waits until both are done.
     - top ``restart_fallback`` on both builds and on channel 1; unit-map
       (restarts before, during and after the deferred lookups and while the
       replay holds a lost booking)
   * - F13
     - All 64 fronthaul slots in use, and a commit gives the slot of queue A
       to queue B. B's credit mirror reads 0 and its request is refused with
       ``RATE_EXCEEDED``. A's sealed words are never debited from its bucket.
     - high
     - Every final sweep returns the credit of every queue, which a
       per-queue store keeps for the queue that next takes a slot. The counts
       of a queue that loses its slot move to an owed record, and sealed and
       released words go to the queue that made the booking.
     - top ``slot_credit`` (four cases) and ``restart_slot`` on both builds;
       unit-cts (a new queue's credit, sealed words of the queue that left, a
       frame sealed after the swap, a dropped booking of the queue that left)
   * - F14
     - 32,768 frames after a commit that changed the fronthaul entries, the
       placeholder lookups and lost bookings take the entry map from before
       that commit again, so fronthaul records carry wrong lengths. After a
       long stop in building, an owner entry is kept and a lost booking counts
       for the slot's earlier queue.
     - high
     - The sequencer retires the saved entry map once the base lies
       ``MAX_LEAD`` frames past the boundary, judged on the whole frame
       number, and the owner entries age on whole frame numbers.
     - unit-cts (lookups and a lost booking 32,765 to 32,769 frames past a
       commit, and a seal 40,001 frames after one)
   * - F15
     - A stored report whose frame lies exactly 2^15 frames behind the
       receiver frame counts as ahead of it and does not age, and a grant
       frame at that distance does not clear its words in flight.
     - medium
     - The report unit counts a frame at that distance as reached, as the
       specification's serial frame order makes it older.
     - top ``frame_wrap`` on both builds (reports at exactly and one frame
       short of 2^15 from the receiver frame). The grant frame case has the
       same cause and no test of its own.
