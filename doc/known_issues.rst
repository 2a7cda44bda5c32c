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
end against the reference model. The segment store holds, compares and
reads back out-of-order segments, and the retained store keeps forwarded
TCP payload until it is acknowledged and compares retransmissions with it.
Use cases 2 and 3 still fail at the top level (section 4). Work may land
with the issues below open. A release has every feature and no known data corruption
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
   * - Faster slot-notice intake
     - ``hd_age`` arms each slot notice with two writes on its one memory
       port, so it takes about 0.17 notices per cycle (``make test
       T=age_notice_rate``) against the 0.35 inserts per cycle of new flows
       at minimum-size frames. A path that arms notices at that rate is not
       built, and the notices back up into the flow table, which then
       refuses inserts (section 4).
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
   * - Retained-copy choices
     - An in-order segment of a holding flow whose advance the segment store
       answered with a run is delivered even when the retained store then
       refuses its append for RETAIN_WINDOW or want of a page, where the
       Hiddenite-DPI Architecture, section 7.1, drops it. No test reaches
       this case. The payload of a SYN is not retained, so a resend of it is
       stripped. A span whose last byte is an unacknowledged FIN keeps its
       retainer until teardown, and the release record's scan point leaves
       out a FIN that took effect. A span that becomes non-empty after its
       flow's last wheel visit is released only at the next visit.
   * - Held-frame comparison order
     - Held frames are compared only with their neighbour in a run. After a
       frame is dropped ahead of the one it differs from, the next frame is
       not compared with the frame before the dropped one, which was already
       delivered, and a dropped frame can reach the lane before a kept frame
       with a lower sequence number. Pair order uses the 40-bit arrival time,
       so two frames held more than 2^39 ns apart are ordered wrongly.
   * - Refused insert of a holding flow
     - A flow whose insert is refused while it holds segments has no task,
       so its held frames are freed unsent and one eviction record of reason
       5 is written. If a frame rejoins the cell during the refused
       write-back, the cell keeps a holder index that the store has already
       drained, and its next request is answered as if the flow held
       nothing.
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
   * - ``top_reasm_cut``
     - Use case 2. The flow table refuses 129 inserts under this load, and
       the model places every one. The refused connections' held frames are
       freed unsent (section 3), so 214 of the generator's 258 hits are
       reported and 33 streams differ from tshark's stream follow. The block
       writes 1 eviction record of reason 5 where 33 are expected.
   * - ``top_reasm_attack``
     - Use case 3, scaled down to 177 connections with an attack share of
       40.3%. Three in-order segments that differ from held bytes and two
       unchecked overlaps leave without an alert, and 7 of 19 refused
       inserts fit no rule of the model, because the refused connections'
       held frames are neither sent nor announced as the model expects.
       Each of the 13 releases writes one eviction record.
   * - ``top_expiry_race``
     - The DR-6 race phase passes. In the relocation phase the 3 table-full
       records carry a count of 1, a field that the specification gives to
       alerts and evictions only. The 3 inserts without a place are thought
       to be victims passed over because another mover held their other
       bucket (section 6).
   * - ``top_ret_stale``
     - DR-23. Release records (251), RETAIN_FULL_DROPS and STRIPPED agree
       with the model, but at the full store the block refuses a different
       late connection than the model. The test waits only for ingress
       before its late phase, so benign acknowledgements that free pages
       reach the store after a late append, and the store decides requests
       in the order they reach it, which the specification leaves free. The
       test or the model must take that order from the block.
   * - ``ftab_burst``
     - 100 inserts that each move one flow, offered one every two cycles,
       are taken at 0.015 per cycle with none refused for a full queue.
       Each holds one of the four movers for about 270 cycles (section 6).
   * - ``age_notice_rate``
     - 1,500 insert notices offered one every three cycles are taken at
       0.173 per cycle against 0.35, because each arm is two writes on the
       one memory port of ``hd_age`` (section 2). Flows that expire within
       about 22 ticks of each other are also visited later than their
       deadline and the slack allow.
5 Targets missed or not yet measured
====================================

The targets of the requirements listed below are missed or have not been
measured. None has been rewritten or waived.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Start-up of the full-size tests
     - ``top_line_rate`` (2^20 flows) and ``top_syn_flood`` (100,000 flows)
       clear the table at 2^10 buckets and then set TABLE_BUCKETS to 22 and
       18 before the preload, so a table clear at full size is not
       simulated. The fingerprint preload forces the write ports of the
       register-file models for 128 cycles and is not zero time.
   * - Line rate with both directions retained
     - A frame that both appends payload and moves the other direction's
       acknowledgement point sends the two requests one after the other
       from its lane. ``top_line_rate`` carries payload in one direction
       only, so the rate of such traffic is not simulated.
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
       by 589.1 ps before its movers and half-open forwarding were added and
       was not synthesized again, so the timing of its 64-entry history, the
       stage-3 key compare and the 24 lock compares of a lookup is unknown.
       ``hd_age`` misses by 463 ps before repair and meets the clock in
       synthesis's estimate (``make synth TOP=hd_age``). ``hd_engine`` misses
       by 883 ps before repair on the ``engine_index`` input of the record
       RAM, a constant in ``hd_top``, and its retained-copy paths by at most
       23 ps (``make synth TOP=hd_engine``). ``hd_parse`` meets it with 128.1 ps,
       ``hd_cmgr`` with 246.8 ps, ``hd_ret`` with 61.6 ps and ``hd_egress``
       with 134.6 ps, each by ``make synth TOP=<unit>`` with the unit's file
       lists where the README gives them. ``hd_seg`` missed by 1,169 ps
       before its timing changes, and the later runs of the whole unit ran
       out of memory on the shared machine. Synthesized alone
       (``make synth TOP=<module> FLIST='$(RTL.seg)'``), ``hd_seg_hold``
       misses by 40.7 ps between registers (S1 to ``s2_run_last`` through two
       chained adders) and ``hd_seg_readback`` by 87.1 ps (the read-back
       walker's run select and gap subtraction to ``gap_ahead``, which meets
       in ``hd_seg_read`` alone), while ``hd_seg_commit``, ``hd_seg_chunks``,
       ``hd_seg_classes``, ``hd_seg_pair`` and ``hd_seg_cmp`` meet it. The
       paths between modules are not measured. No unit has been
       routed, so the slack is not known at either corner. Slack before
       repair moves with unrelated changes in a unit, so every figure holds
       only for the tree it was taken from.
   * - Use cases 2 to 6
     - Use case 2 runs as ``top_reasm_cut`` and use case 3 as
       ``top_reasm_attack``, both failing (section 4). Use case 3 runs 177
       connections instead of 10,000 and peaks at about 300 held chunks
       against a watermark of 16,384, because the simulator can't fill 256K
       chunks in the time of a test, so eviction at the watermark is not
       reached at the top level. Use case 4 runs as ``top_syn_flood`` with
       100,000 established flows and passes. Use case 5 runs as
       ``top_accounting`` and use case 6 as ``top_malformed_policy``, both
       passing.
   * - CI time
     - Missed. The last run of ``.ci/run`` on a fresh clone with 8 cores
       and an empty HOME passed in 45.1 minutes: ``make lint test elab``
       took 44.1 minutes and 266 processor minutes (167 runs passed, 0
       failed, 6 known issues) and ``make mutants`` 52 s. Whole-block runs
       take up to 6.5 GB, so three run at once here, each taking a free
       slot when it starts, and each keeps two cores busy. Every such run
       spends 13 to 20 s compiling and 65 to 100 s on its first 6,000
       cycles, even when idle, and the macro models' arrays cost about
       1.6 GB and 35 s of it. No cheaper macro model was found that keeps
       the pin behaviour and passes lint and elaboration. The ten-minute aim
       for ``make lint test elab`` and the 20-minute aim for the whole script
       are missed, and a machine with 2 cores, on which one whole-block run
       fits at a time, is expected to pass CI's limit of 120 minutes.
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
       Verification plan, section 7). Rows M43 to M48 are the share of
       ``hd_ret``.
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
   * - Relocation rate
     - Inserts that need a move run in four movers beside the write-back
       pipeline, each holding only its own buckets, and a victim whose other
       bucket another mover holds is passed over, so an insert can find no
       place that a later try would place. Each one-move insert holds a
       mover for about 270 cycles, and the 16 write-back IDs cap such inserts
       near 0.06 per cycle (``make test T=ftab_burst``). While the head of
       the queue waits for a mover or a locked bucket, the port waits up to
       1,023 cycles before it refuses. Refused inserts raise no event and set
       no ERR_STATUS bit.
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
     - ``hd_seg_commit.sv`` holds 605 lines of logic, ``hd_ftab_op.sv`` about
       990 lines and ``hd_engine_lane.sv`` over 1,000, and ``hd_ret.sv`` 626
       lines of code, past the split of about 600 lines of logic that the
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
     - The model can't predict which insert is refused, so it takes each
       refusal from the block's output: it tries the points where a
       differing flow could have been refused and keeps the one that
       explains its output furthest, then compares REFUSED_INSERTS and
       TABLE_FULL exactly (Hiddenite-DPI Verification plan, section 2.4). A
       refused TCP flow that held nothing and is inserted by its next frame
       leaves no trace but the count, so such a refusal fails a test.
   * - Retained copy in other tests
     - The model creates the retained copy only in the retained-copy tests,
       so a test without it never expects a stripped resend or an
       acknowledgement dropped for running ahead of the scan point. The
       acknowledgement distance in the state lines is masked in the
       comparison.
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
   * - Full-size tests
     - ``top_line_rate`` and ``top_syn_flood`` reach into the fingerprint RAM
       models for the preload, so they can't use a prebuilt block.
