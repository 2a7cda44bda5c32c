.. =============================================================================
.. known_issues.rst: open features, weaknesses, failing tests and limits
.. =============================================================================

============================
Hiddenite-DPI Known Issues
============================

1 Design state
==============

The whole packet path is built, from ``hd_parse`` through the context
manager, flow table, memory interface, engines and binder to ``hd_egress``,
together with ``hd_host`` and ``hd_age`` (timer wheel, idle expiry, load
number sweep and flow-end records). The units are connected in ``hd_top``,
and the top-level tests run frames, registers, HBM and the host rings end to
end against the reference model. The segment store is connected and holds
and reads back out-of-order segments, but its top-level tests still fail
(section 4). The retained store is built as a unit and not connected. Work
may land with the
issues below open. A release has every feature and no known data corruption
or hang.

2 Features not yet built
========================

The features that the requirements or the architecture call for and that the
RTL does not contain yet are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State and effect
   * - Segment store at the top level
     - ``hd_seg`` is connected to the engines, the frame store, the memory
       interface, the flow table and the host. Segments above the scan point
       are held and read back, and ``top_split``, ``top_reasm_fill`` and
       ``top_reasm_directed`` pass. Use cases 2 and 3 fail, mostly on
       refused inserts and on the comparison of two held frames (section 4).
       A flow whose insert is
       refused while it holds segments is not released, because no lane
       task exists for it and ``hd_seg`` has no release input from
       ``hd_bind``, so its chunks and frames stay allocated until the table
       is cleared.
   * - Comparison of two held frames
     - An in-order segment is compared with each held frame it overlaps
       (DR-15), but two overlapping held frames are not compared with each
       other, so a changed later-arrived held frame is read back without its
       drop bit and scanned (``seg_pair``).
   * - Retained copy
     - ``hd_ret`` (page and retainer allocators, page tables in HBM,
       appends, comparisons, frees at acknowledgement, release) and its
       memory arbiter are built and pass their unit tests, and ``hd_egress``
       removes the payload of a frame released with the strip bit. Not
       built: the engine side (requests from ``hd_tcp``, the byte classes of
       the Hiddenite-DPI Architecture, section 7.1, the acknowledgement
       check and the strip bit), the state-line layout of that section, the
       RETAIN_* registers, counters 48 to 55 and the release record in
       ``hd_host``, the RETAIN_AGE release in ``hd_age``, and the placing of
       ``hd_ret`` in ``hd_top``. Bytes below the scan point are therefore
       forwarded unchecked (section 3), and the retained-copy tests fail.
   * - Moves of several inserts at once
     - Relocation runs alone in ``hd_ftab_slow`` after the write stage and
       the own-key reads have drained, so moves of several inserts at once
       are not built. Inserts that arrive meanwhile are refused once the
       queue of four has stayed full for three cycles (section 6).
   * - Table rebuild after reset
     - The on-chip fingerprints and the half-open table are not rebuilt from
       the records in HBM after a reset. Software must clear the table, so
       every flow is forgotten, and established TCP flows are untracked
       (POLICY.UNTRACKED_VERDICT) until they end.

3 Listed weaknesses
===================

The weaknesses below are known in the specification and stay open until the
parts named in their rows are built or a fix is found.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Bytes below the scan point (DR-3, DR-16)
     - A retransmission that lies wholly below the scan point is forwarded
       without scan or compare. When the receiver discarded the first copy
       (TTL expired one hop on, or a PAWS reject of an old TCP timestamp), a
       changed second copy reaches it unscanned and no conflict alert is
       raised. A nonzero MIN_TTL removes the TTL case, but its reset value of
       0 leaves the check off. The PAWS case has no defence yet, and
       ``top_retransmit`` fails on it.
   * - Load number of half-open contexts
     - A half-open entry does not hold the load number, so a context taken
       from the half-open table comes back with number 0. It restarts at the
       root unless the current number is also 0, which only matters for a
       state reached by scanning data carried on a SYN. The wheel's sweep
       visits records in HBM only, so the load floor does not cover the
       half-open table.
   * - RST away from the scan point
     - An RST that is not exactly at the scan point is forwarded and the flow
       stays ESTABLISHED (DR-17). A receiver that accepts any in-window RST
       drops its connection while the record stays, until idle expiry removes
       it after TIMEOUT_EST (``age_wheel`` checks the expiry of idle
       ESTABLISHED records).
   * - Page share
     - The share bounds flows that outrun their lane, not many flows. The
       first frame of a cell is never dropped by it, so many flows of one
       jumbo frame each can still fill the frame store. With more than about
       ten flows above their lane beside 670 pages of benign traffic, the
       free pages fall below 608 and the second jumbo frame of a flow within
       its lane can be dropped. A flow keeps the pages it was granted while
       the store was emptier.
   * - Segment store size
     - At full size the holder table, frame records and links of ``hd_seg``
       take about 8.9 MB on chip against the 1.6 MB of the budget, mostly in
       the frame records (Hiddenite-DPI Architecture, section 7.2).
   * - Refused holds
     - A segment that the store refuses (holes, bytes, share, table) or that
       conflicts changes no state at all, so its acknowledgement, window and
       FIN are lost with it.
   * - Holder entry during a comparison
     - The holder entry is not locked while an in-order segment is compared
       with held frames. This is correct only because an engine sends one
       request per flow at a time, and only an eviction mark can reach the
       entry meanwhile.
   * - Held frame time stamps
     - A held frame keeps the low 40 bits of its arrival time, so a frame
       held longer than 2^40 ns (about 18 minutes) comes back with a time
       off by a multiple of 2^40 ns.
   * - Holds behind the copy queue
     - A hold waits for room in the store's copy and move queues instead of
       being refused, so a long burst of holds backs up into the engine
       lanes. Its effect on throughput is not measured.
   * - Read-back and ingress
     - Read-back beats are written into the frame store only in cycles in
       which the parser offers no beat, and a reserved frame can also wait
       for pages that ingress takes, so while ingress offers a beat every
       cycle the read-back waits.
   * - Segment store victim
     - Holders sit in classes of 64 chunks, so the victim is a holder of the
       largest class, not always the single largest holder. Victims are
       found and marked one at a time, and an eviction counts its chunks as
       free from its mark, so fewer evictions may start than the deficit
       needs until earlier ones finish.
   * - Segment store limits
     - The 1 MB limit counts each run's span plus the new segment's length,
       so overlapping copies count more than once. A segment that touches
       more than two runs, or a run of more than 64 frames, is refused as
       unchecked even where its overlap spans 64 frames or fewer. A skipped
       range over 16 MB is reported with a saturated length in the event.
   * - Segment store read-back rate
     - One walker serves the 12 read-back slots at two cycles per chunk and
       one frame at a time, and the writer into the frame store takes one
       frame at a time. No rate was measured. The copy reads a frame's next
       page only after the response to the page's first beat.

4 Failing tests
===============

The tests below are registered with a known-issue reason (``_KNOWN`` in their
``tests.mk``), so they are run and reported but do not fail ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``top_retransmit``, ``top_ret_legit``, ``top_ret_forged``,
       ``top_ret_window``, ``top_ret_stale``, ``top_ret_flood``
     - The retained copy is not connected (section 2), so changed copies
       below the scan point leave unscanned and without a conflict alert,
       copies below the acknowledgement point keep their payload, nothing is
       refused for the window, a page or a busy store, and no release record
       is written. Each test's reason in ``dv/top/tests.mk`` names what it
       saw.
   * - ``top_reasm_cut``
     - Use case 2. The flow table refuses 219 inserts under this load, which
       the model does not follow, and the refused flows' held frames never
       leave, so frames, verdicts, mirror flags and hits (193 against the
       model's 258) differ. The tshark stream follow and the crc32 flow IDs
       agree with the model.
   * - ``top_reasm_attack``
     - Use case 3, scaled down to 177 connections. Two differing held frames
       are not compared (section 2), so 19 later-arrived held frames leave
       without a conflict alert, 9 in-order segments that differ from held
       bytes leave, and 55 refused inserts are not followed by the model.
       Benign hits (248 of 248) and the 186 benign stream directions that
       tshark follows agree with the model. No eviction is reached
       (section 5).
   * - ``top_reasm_directed``
     - Passes, but its run in the last CI run took 2,098 s after the
       simulator restarted it at a slower level, close to the 2,400 s limit
       of a test, so it stays registered until its run time is steady.
   * - ``top_jumbo_pages``
     - The flow table refuses 19 inserts while 9,000 B frames arrive at
       line rate, although no relocation holds its queue, so the three-cycle
       wait is reached under light load. The refused flows lose their first
       frame's context, and hit offsets and state lines differ from the
       model. The cause of the full queue is not found. It passed before
       inserts could be refused.
   * - ``top_new_flows``
     - The block takes 100.00 Gb/s of new UDP flows with no stall cycle,
       refusing 4,323 of 10,000 inserts at line rate, and every refused flow
       is inserted on its retry (``make test T=top_new_flows``, in the last
       CI run). The model has no rule for
       refused inserts and expects table-full records for them.
   * - ``top_expiry_race``
     - The DR-6 race phase passes. In the relocation phase 23 of 210 flows
       are refused inserts and end in no flow-end record, which the model
       does not follow.
   * - ``ftab_burst``
     - Relocations run one at a time, so 100 inserts that each move one
       flow, offered at one every two cycles, are taken at 0.014 per cycle
       and 72 of them are refused for a full queue.
   * - ``ftab_stream``
     - The half-open removal of an insert waits in the write stage behind
       one from the same set less than five cycles earlier (a hazard of
       ``hd_ftab_half``), so 400 move-free inserts at one every two cycles
       reach 0.499 per cycle against the test's 0.5.
   * - ``seg_pair``
     - The comparison of two overlapping held frames is not built
       (section 2).

5 Targets missed or not yet measured
====================================

The targets of the requirements listed below are missed or have not been
measured. None has been rewritten or waived.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Use case 1 at 2^20 flows
     - ``top_line_rate`` preloads 2^17 flows in a table of 2^19 buckets, not
       the use case's 2^20. Every frame is still a context miss, and all four
       phases take 100.0 Gb/s with no stall cycle and at most 54 context reads
       outstanding (``make test T=top_line_rate``). A table of 2^20 flows needs
       TABLE_BUCKETS 22, whose clear alone takes about 256K cycles, and the
       simulator runs the whole block at a few hundred cycles a second, so
       the full size has not been run.
   * - Use case 4 at 100,000 flows
     - ``top_syn_flood`` keeps 20,000 established flows beside the flood
       instead of 100,000, for the same reason.
   * - Timing of the full design
     - ``make synth TOP=hd_top`` was tried twice and gave no figure. The first
       run stopped when the machine, shared with other jobs, ran out of
       memory at about 7 GB. The second ran for 11 minutes, reached 15.6 GB
       in the mapping step, and was stopped to free the machine for the CI
       run. About 20% of its gates came from RAM wrappers built of
       registers and 18% from the read multiplexers of such wrappers, so
       425 MHz at the ASAP7 slow corner is not shown for the whole block.
   * - Timing of the units
     - Before repair, with ideal clocks, ``hd_mem`` misses the clock by
       49.9 ps (``make synth TOP=hd_mem``). Its seven failing endpoints are
       the previous-block register of the write issue stage, reached from the
       128-entry issue arbiter through the line select and a block decrement.
       A decrement formed in every entry removed them, but the read delivery
       pick then missed by 119.0 ps, so it was not kept. ``hd_ftab`` missed
       by 589.1 ps and ``hd_age`` by 469 ps before this tree's changes to
       them, and neither was synthesized again. ``hd_engine`` met the clock
       with 3.6 ps to spare before its expiry-rejoin change
       (``make synth TOP=hd_engine``). ``hd_parse`` meets it with 128.1 ps,
       ``hd_cmgr`` with 246.8 ps, ``hd_ret`` with 61.6 ps and ``hd_egress``
       with 134.6 ps, each by ``make synth TOP=<unit>`` with the unit's file
       lists where the README gives them. ``hd_seg`` missed by 1,169 ps
       before its timing changes, and the two later runs of the whole unit
       ran out of memory on the shared machine. Synthesized alone, its
       modules ``hd_seg_hold`` (-121.7 ps, every failing path from the
       ``read_room`` input), ``hd_seg_classes`` (-146.8 ps, before the reset
       change), ``hd_seg_chunks`` (-29.1 ps) and ``hd_seg_read`` (-18.8 ps)
       miss, and the paths between them are not measured. No unit has been
       routed, so the slack is not known at either corner. Slack before
       repair moves with unrelated changes in a unit, so every figure holds
       only for the tree it was taken from.
   * - Use cases 2 to 6
     - Use case 2 runs as ``top_reasm_cut`` and use case 3 as
       ``top_reasm_attack``, both failing (section 4). Use case 3 runs 177
       connections instead of 10,000 and holds no region near its
       watermark, because the simulator can't fill 256K chunks in the time
       of a test, so eviction is not reached at the top level. Use case 4
       runs as ``top_syn_flood`` with 20,000 established flows instead of
       100,000. Use case 5 runs as ``top_accounting`` and use case 6 as
       ``top_malformed_policy``, both passing.
   * - CI time
     - Missed. The last run of ``.ci/run`` on a fresh clone with 8 cores
       and an empty HOME passed in about 70 minutes: ``make lint test elab``
       took 69.1 minutes (142 runs passed, 0 failed, 14 known issues) and
       ``make mutants`` 50 s. Since the
       segment store joined the block a whole-block run takes up to 5.2 GB,
       and five at once ran the 23 GB machine out of memory, so the runs
       now take one slot per 6 GB available (three here). The slots form
       fixed chains of runs, so one run that the simulator restarted at a
       slower level (``top_reasm_directed``, 2,098 s) left the last eight
       tests of its chain to run one after another while the other slots
       stood idle. Unit tests now run in the event-driven simulator, which
       cut their processor time from 58 to about 10 minutes. The ten-minute
       aim for ``make lint test elab`` and the 20-minute aim for the whole
       script are missed, and a machine with 2 cores is expected to come
       near CI's limit of 120 minutes.
   * - Coverage
     - The coverage target (90% of lines and branches, and the test plan's
       cover points) is not built.
   * - Formal proofs
     - The formal target is not built. The ownership and per-flow order
       proofs at two engines of two cells and four flows have not been run.
       The Murphi models of ``make model`` check the protocol but are no
       substitute.
   * - Mutants
     - Two waived rows, M01 and M16, keep their reasons after their proofs
       of equivalence gave no answer in 900 s. Every other row of the table
       is killed by ``make mutants``, after new or changed tests for M35,
       M38, M39 and M40, which survived their first run (Hiddenite-DPI
       Verification plan, section 7). ``hd_ret`` has no share of the table
       yet.
   * - Place and route
     - ``make pnr`` is not built. No unit has been placed and routed, proved
       equal to its RTL, or simulated as a netlist from an unknown state.

6 Limitations
=============

The behaviours below are known from the RTL and differ from what a user could
expect, or from the specification as it stands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limitation
     - Reason
   * - IPv6 routing header with segments left
     - The TCP and UDP pseudo-header uses the IPv6 destination address, not
       the final destination of a routing header whose segments left is not
       zero, so such frames can be classed L4_CSUM by mistake.
   * - Frames longer than 16,383 bytes
     - The frame length is held in 14 bits and saturates. Such frames are
       class LENGTH, and they are counted, and when forwarded sent, with the
       saturated length. Setting ERR_DROP bit 3 drops them.
   * - Repeated TCP options
     - When an option appears twice, the last one is used. A window scale
       above 14 is taken as 14.
   * - Wheel block pool
     - The timer region holds 1M blocks of seven entries. Stale entries (a
       moved or deleted flow's old entry) take room until their tick fires.
       An entry that finds no free block is lost, and its flow is never
       expired or swept. The loss is seen only on ``hd_age``'s
       ``stat_entry_lost`` output, which no counter takes.
   * - Timer region errors
     - A read error on a block loses the rest of that tick's list, and on a
       free-chain block it loses the chain, so those flows are not visited
       again. A record read error drops the entry. ``hd_age`` ignores write
       responses, and a failed timer write is seen only in ERR_STATUS.
   * - Wheel visit rate
     - Up to eight tick lists are walked at once, each one block at a time,
       seven entries per HBM read latency, and 32 visits are in flight. A
       tick whose lists take longer than that makes later ticks late.
   * - Extra visits
     - An insert or a move places the entry at the next tick, and an
       ESTABLISHED flow comes back within TIMEOUT_CLOSING, so both cost
       record reads beyond one per timeout. A renumber task is sent to a flow
       that a frame has already renumbered when the visit read the older
       number.
   * - Notices at a table clear
     - A notice taken in the cycle of CTRL.TABLE_CLEAR, and notices waiting in
       ``hd_age``'s queue then, are dropped, so software must stop traffic
       before a clear, as the start-up sequence does.
   * - Half-open judgement in flow-end records
     - The state line has no bit that records a completed handshake. For a
       flow that was never inserted, ``hd_age`` takes an ACK seen in each
       direction as proof of it, and writes no record otherwise.
   * - Producer offset writes
     - A ring's producer offset is written when no record is waiting, after
       eight records, and before a full ring stalls, not after every record.
   * - Ring full rule
     - A record is written only when the ring's free space is at least twice
       its length, which is how the specification's "within one record" is
       read.
   * - Ring and image alignment
     - A ring must be at least 4 KB. LOAD_ADDR must be 16-byte aligned, and an
       image with a wrong magic ends the load with the loader error bit.
   * - Relocation one at a time
     - An insert whose candidates hold its own fingerprint reads their key
       lines in ``hd_ftab_own`` (eight places) beside the write stage, and
       answers return by ID as operations finish. Relocation still runs
       alone in ``hd_ftab_slow`` after the write stage and ``hd_ftab_own``
       have drained, and inserts arriving meanwhile are refused once the
       queue of four has stayed full for three cycles. ``make test
       T=ftab_burst`` places all 200 inserts of a one-in-eight own-key mix at
       148.8 Mpps, but refuses 95 of 100 inserts that each move one flow at
       one every two cycles. At 100 Gb/s of new flows ``top_new_flows``
       refuses 4,323 of 10,000 inserts, mostly because the write stage waits
       for room in ``hd_age``'s slot-notice intake. Refused inserts raise no
       event and do not set an ERR_STATUS bit.
   * - Fingerprint port under a flood of new flows
     - Each fingerprint bank is split in halves by row parity, so a read of
       two buckets takes two cycles only when they fall in different rows of
       one half (one in four). A lookup and an insert per frame at
       148.8 Mpps need about 0.88 port cycles per cycle. This follows from
       the schedule and is not measured on its own.
   * - Relocation search
     - A relocation follows one random path of up to four moves instead of
       searching every path, so it can refuse an insert that a full search
       would place. ``make test T=ftab_fill`` refused 1 of 4,096 inserts at
       load 0.5.
   * - Half-open table size and limits
     - A half-open entry takes 704 bits, so the table needs 2.75 MB against
       the 2 MB budget. A handshake that lasts over 4.29 s or carries over
       64 KB before it completes is restored wrongly from the table.
   * - Control task time stamps
     - Lookups injected for control tasks carry time stamp 0 and direction 0.
   * - Full-size table clear
     - A table clear at full size takes about 256K cycles (0.6 ms).
   * - Write queue corner cases
     - Two masked writes that together fill a line still read HBM. A
       successful masked write clears the line's poison even if other bytes
       came from a failed write. About 140 failed lines with no rewrite fill
       the write queue and stall writes. A read pinned to a queued write that
       later fails returns its data without an error. A write can wait behind
       a long stream of reads that miss its line; this is not measured.
   * - Directory admission
     - Every accepted lookup reserves a free cell until it commits, so with
       two or fewer free cells left lookups wait. A control task at its
       flow's reference cap waits in a one-entry register and holds back
       other control tasks.
   * - Page accounting
     - ``hd_cmgr`` keeps each handle's page count from the descriptor write,
       which must reach it at least one cycle before the frame's lookup (the
       parser's lookup queue ensures it). Pages come off at a release in the
       order the cell's references were dispatched, which holds because each
       cell's tasks complete in order. The unit testbench always returns
       references in order, so a reordering would not be seen.
   * - R6 marking
     - ``hd_cmgr`` marks every cell opened by a SYN or SYN-ACK miss for the
       HBM read of R6, including cells whose context came from the half-open
       table.
   * - Sequencer choices
     - Data from a direction whose
       handshake was not seen is forwarded unscanned. The window check of a
       direction starts only once the other direction's ISN is known. With
       WINDOW_CHECK set, an RST outside the window is dropped and counted as
       out of window, like any segment. Stream offsets wrap after 2^44 bytes
       of a direction.
   * - Register slave ready after reset
     - The AXI4-Lite ready outputs come straight from registers. They are low
       from the first clock edge of a reset and in the first cycle after it,
       so an access offered in that cycle is held by the master and taken one
       cycle later, as the specification's reset section states. At the
       first edge of a reset they still hold their value from before it, so
       an access offered at that very edge could be taken and lost with the
       reset. A master in reset offers none.
   * - Half-open sweep time
     - ``hd_ftab`` has no time input, so the sweep of the half-open table
       takes the time stamp of the newest context request. With no traffic
       nothing ages, and entries age by the traffic's time stamps rather than
       ``time_ns``.
   * - Long files
     - ``hd_seg.sv`` holds about 800 lines and ``hd_engine_lane.sv`` about
       700, mostly port lists and instance wiring, and ``hd_ret.sv`` 626
       lines of code, around the split of about 600 lines of logic that the
       house style sets.
   * - Retained store corner cases
     - In ``hd_ret`` a page-table line lost to an HBM read error during a
       free walk leaks its pages until the next table clear. A table clear
       must come with no request in progress; the checker asserts it but
       can't see a job already inside the writer. Each of the two allocators
       keeps a summary of 16,384 flops with a per-word write decode, about
       two thirds of the unit's 580,000 gates.
   * - Poisoned-read flag
     - ``hd_host`` takes a poisoned read and an HBM read error alike
       (reason 1), so its poisoned input and the package's poisoned reason
       value are redundant.

7 Verification gaps
===================

The points below are known not to be checked, or checked only in part.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Gap
     - State
   * - Top-level tests in Verilator
     - The top-level tests run in the event-driven simulator only, because the
       cycle-based build of the whole block did not finish in an hour on a
       shared machine (``tools/README.rst``). Line and branch coverage, which
       will come from Verilator, has no top-level share until that build is
       shortened, for example by an engine with flat ports compiled once.
   * - Refused inserts in the model
     - The reference model has no rule for refused inserts. A test in which
       the block refuses one fails on that flow's records, as
       ``top_new_flows`` and ``top_expiry_race`` do.
   * - Retained-copy model
     - The model of the retained copy was written before the specification
       settled that a segment straddling the acknowledgement point is
       stripped whole and that a dropped segment's acknowledgement moves
       nothing, and it is not yet checked against those rules. It runs only
       in the retained-copy tests.
   * - Eviction at the top level
     - No top-level test fills the segment region to its watermark, so
       eviction, a full holder table and a teardown that meets an eviction
       are checked only by the unit tests of ``hd_seg`` and by the model's
       self-test.
   * - Constants shared with the design
     - The reference model takes the event and hit record layouts, enum
       values and counter indices from ``hd_pkg``. Its self-test pins the
       record layouts to the specification's byte tables, but not the other
       constants.
   * - Key byte order in event records
     - The specification does not state the byte order of the key in event
       records. The model assumes the order of the key line.
   * - Page share at the top level
     - The model can't predict which frames the page share drops, so a test
       leaves such frames open and checks the counters' relations instead.
   * - Window check
     - The window check is exercised at the top level only by
       ``top_rst_ahead``. The model checks a direction only when both ISNs
       are known, and an RST on a direction whose ISN is unknown is left open
       by the specification.
   * - SYN flood
     - ``top_syn_flood`` runs use case 4 with 20,000 preloaded flows and 12
       SYNs in every half-open set but one, not 100,000 flows (section 5).
   * - Full-size tests
     - ``top_line_rate`` and ``top_syn_flood`` reach into the fingerprint RAM
       for the preload, so they can't use a prebuilt block. At TABLE_BUCKETS
       22 the table clear and the preload take about 262,000 cycles each
       before any traffic, more than the traffic of all four phases of
       ``top_line_rate``, which is why both run at reduced sizes.
