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
end against the reference model. Reassembly of out-of-order segments is not
built yet. Work may land with the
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
   * - Segment store
     - ``hd_seg`` is built and passes its unit tests, but it is not
       connected. ``hd_pbuf`` has no reservation or write port for
       read-back, ``hd_tcp`` and ``hd_engine`` send no holds or advances and
       do not scan delivered frames, ``hd_bind`` has no completion for a
       read-back frame, and ``hd_top`` still ties off the segment port of
       ``hd_mem``, the second task-by-slot port and the second page-free
       port. The interim rule of the specification (section 3.5) therefore
       still applies: a segment above the scan point is forwarded unscanned
       with a gap alert, and a pattern in or across it is missed.
   * - One-at-a-time overlap comparison
     - The comparison of overlapping bytes in the frame store (DR-15) is not
       built in ``hd_seg``. An advance that overlaps a run is answered RUN
       without comparing, and overlapping held frames are read back with the
       later copy's bytes skipped but not compared, so a conflicting copy is
       forwarded without a conflict alert. The case is planned in the
       Hiddenite-DPI Verification plan, section 5.
   * - Retained copy
     - The retained store of the Hiddenite-DPI Architecture, section 7.1, is
       not built. Forwarded payload is not kept in HBM, so bytes below the
       scan point are not compared with what was forwarded (DR-16), a
       segment wholly below the acknowledgement point is not stripped of its
       payload (DR-22), and there are no RETAIN_WINDOW or RETAIN_AGE
       registers. DR-21 to DR-24 are not covered by any test. Section 3 gives
       the effect.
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
       take about 9.7 MB on chip against the 1.6 MB of the budget, mostly in
       the frame records (Hiddenite-DPI Architecture, section 7.2).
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
   * - ``top_retransmit``
     - The changed retransmission below the scan point of section 3 is
       forwarded unscanned with no conflict alert.
   * - ``top_new_flows``
     - A new UDP flow in every 64 B frame stalls ingress: 49.0 Gb/s is
       taken with 46,899 stall cycles over 10,000 frames
       (``make test T=top_new_flows``).
       Every flow is inserted and none refused. The same test with 600 flows
       passes, so the inserts fall behind once their queues fill.
   * - ``top_accounting``
     - Seven of the expiry records are formed later than one tick (16 ns)
       plus 3 us after the deadline, by up to 1.5 us. The requirement of
       use case 5 is one tick. No other record differs from the model.
   * - ``top_expiry_race``
     - 17 UDP frames, offered 205 to 366 cycles after the expiry task's
       key-line read, are counted in no flow-end record and start no flow
       (DR-6). By the code, such a frame rejoins the draining cell after the
       write-back's snapshot and runs on the closed context, and the cell's
       second write-back of a closed context writes nothing. The relocation
       phase beside the wheel (DR-4) moved 20 of 210 flows and showed no
       error.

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
       81.9 ps (``make synth TOP=hd_mem``). Its failing paths run from the
       write queue's merge stage through the settling check of a failed
       write to the line registers of the poison table. ``hd_ftab`` misses
       by 589.1 ps (``make synth TOP=hd_ftab``, about 5 minutes) from the
       write-back queue through the fingerprint read choice and the lookup
       acceptance to the bucket registers of the lookups in flight.
       ``hd_engine`` misses by 201.6 ps (``make synth TOP=hd_engine``) in
       the TCP stage, from the direction register through the sequence
       differences of stage 1. ``hd_pbuf``, ``hd_bind``, ``hd_egress`` and
       ``hd_host`` meet the clock before repair with 77, 47, 408 and 39 ps
       to spare, each by ``make synth TOP=<unit>``. ``hd_age`` misses by
       469 ps (``make synth TOP=hd_age``) from a visit's pending arm through
       the arm tick adder to the wheel's operation register, and ``hd_seg``
       by 1,169 ps (``make synth TOP=hd_seg FLIST='rtl/common/common.f
       rtl/common/prims.f rtl/seg/seg.f'``) in its read-back job queue, with
       further paths in the chunk allocator (-708 ps) and from the holder
       arbiter to the holder RAM (-643 ps). These are the figures after two
       rounds of fixes in the RTL. No unit has been
       routed, so the slack is not known at either corner.
   * - Use cases 2 to 6
     - Not run, except use case 4 (``top_syn_flood``), whose state is given
       in section 7. The top-level tests cover parts of the others
       (malformed input, corner cases, reset, a fast flow and the page
       share), but no test runs them at their stated load.
   * - CI time
     - Missed. Two runs of ``.ci/run`` on fresh clones with 8 cores took
       1,270 and 1,272 s, against 20 minutes, and ``make lint test elab``
       took 20.5 and 20.7 minutes, against the aim of ten. The top-level
       tests, in the simulator with at most five at once, take about 13 of
       those minutes, and the unit tests in Verilator most of the rest. This
       is the second attempt: the first shared one build of the block per
       table size and took 59 minutes. A machine with 2 cores would take
       about four times as long, near CI's limit of 120 minutes. Compiling
       the engine once in Verilator, which would let the top-level tests run
       there from one build, needs an engine with flat ports, because
       Verilator refuses modports at a hierarchical block's boundary.
   * - Coverage
     - The coverage target (90% of lines and branches, and the test plan's
       cover points) is not built.
   * - Formal proofs
     - The formal target is not built. The ownership and per-flow order
       proofs at two engines of two cells and four flows have not been run.
       The Murphi models of ``make model`` check the protocol but are no
       substitute.
   * - Mutants
     - ``make mutants`` kills 28 of the 30 drawn faults, and the two
       survivors, M01 and M16, are waived with their reasons after their
       proofs of equivalence gave no answer in 900 s. The tests of M15 and
       M21 were changed after the first run, in which both survived. The draw
       left out ``hd_ftab``, ``hd_age``, ``hd_seg`` and ``hd_mem_rd``,
       whose RTL was being rebuilt, so those units have no share of the
       table yet.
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
     - A tick's list is read one block at a time, seven entries per HBM read
       latency, and 32 visits are in flight. A list longer than one tick can
       take makes the later ticks late, which is allowed but delays expiry.
       The visit rate has no test at the top level.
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
   * - Own-key inserts and relocation one at a time
     - Half-open writes, deletes and inserts that find a free slot are taken
       one every two cycles, but an insert whose candidates hold its own
       fingerprint (it must read their key lines) or that must relocate runs
       alone in ``hd_ftab_slow`` while the write-backs behind it wait. Moves
       of several inserts at once and the refusal of an insert that can't be
       queued are not built, and there is no refused-insert counter. Answers
       stay in arrival order, because ``hd_bind_wb`` matches them by order.
       At load 0.5 about one insert in eight reads key lines, so a flood of
       new flows into a loaded table is not taken at line rate.
       ``make test T=ftab_stream`` takes move-free inserts at 0.500 per cycle
       but fills a table of 2,048 slots to load 0.5 at only 0.094 per cycle.
   * - Fingerprint port under a flood of new flows
     - Lookups and inserts share the fingerprint read port, and a read of two
       buckets in one bank takes two cycles. A lookup and an insert for every
       frame at 148.8 Mpps need about 1.05 port cycles per cycle, so such a
       flood is limited to about 95% of line rate even when no insert reads
       key lines. This follows from the port's schedule and is not measured.
   * - Relocation search
     - A relocation follows one random path of up to four moves instead of
       searching every path, so it can refuse an insert that a full search
       would place. ``make test T=ftab_fill`` refused 0 of 4,096 inserts at
       load 0.5, and ``ftab_stream`` 2 of 1,024 with lookups beside them.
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
   * - Engine interim rule and sequencer choices
     - A spoofed in-window segment far above the scan point moves the scan
       point past real data under the interim rule, and that data is then
       forwarded unscanned as a retransmission. Data from a direction whose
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
   * - Long segment store files
     - ``hd_seg_hold.sv`` and ``hd_seg_read.sv`` hold about 950 and 750
       lines, past the split of about 600 lines of logic that the house style
       sets.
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
