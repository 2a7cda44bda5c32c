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
together with ``hd_host`` and the flow-end records of ``hd_age``. The units
are connected in ``hd_top``, and the top-level tests run frames, registers,
HBM and the host rings end to end against the reference model. Reassembly of
out-of-order segments and aging are not built yet. Work may land with the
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
     - Segments above the scan point are not held, and there is no read-back,
       overlap comparison, chunk allocator, holder table or eviction. The
       interim rule of the specification (section 3.5) forwards such a
       segment unscanned, announces the skipped range in a gap alert, moves
       the scan point to its end and returns the automaton to the root. A
       pattern in or across the skipped range is missed, and segments that
       arrive reversed are not reassembled.
   * - One-at-a-time overlap comparison
     - The rule that compares an in-order segment with one overlapped held
       frame at a time (Hiddenite-DPI Architecture, section 7, and DR-15 of
       the design review) is part of the segment store and not built. The
       case is planned in the Hiddenite-DPI Verification plan, section 5.
   * - Retained copy
     - The retained store of the Hiddenite-DPI Architecture, section 7.1, is
       not built. Forwarded payload is not kept in HBM, so bytes below the
       scan point are not compared with what was forwarded (DR-16), a
       segment wholly below the acknowledgement point is not stripped of its
       payload (DR-22), and there are no RETAIN_WINDOW or RETAIN_AGE
       registers. DR-21 to DR-24 are not covered by any test. Section 3 gives
       the effect.
   * - Timer wheel and idle expiry
     - ``hd_age`` writes flow-end records for FIN and RST teardown only.
       Nothing issues expiry tasks, so an idle flow stays in HBM until a FIN
       or RST ends it. TICK_NS and the TIMEOUT registers have no effect, and
       the timer region of HBM is not used or cleared.
   * - Load-number sweep
     - The sweep that would rewrite every record's load number before the
       8-bit number wraps belongs to the timer wheel and is not built
       (section 3).
   * - Wheel entry after a relocation
     - Relocation moves only flows that are not resident and hold no
       segments, as the design review requires (DR-4). It does not re-arm the
       moved flow's wheel entry, because there is no wheel yet.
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
   * - Load number wrap
     - A flow that stays in HBM across exactly a multiple of 256 automaton
       loads resumes in the automaton state it was saved in, because its
       saved load number equals the current one again.
   * - Load number of half-open contexts
     - A half-open entry does not hold the load number, so a context taken
       from the half-open table comes back with number 0. It restarts at the
       root unless the current number is also 0, which only matters for a
       state reached by scanning data carried on a SYN.
   * - RST away from the scan point
     - An RST that is not exactly at the scan point is forwarded and the flow
       stays ESTABLISHED (DR-17). A receiver that accepts any in-window RST
       drops its connection while the record stays, and without idle expiry
       the record is never removed.
   * - Page share
     - The share bounds flows that outrun their lane, not many flows. The
       first frame of a cell is never dropped by it, so many flows of one
       jumbo frame each can still fill the frame store. With more than about
       ten flows above their lane beside 670 pages of benign traffic, the
       free pages fall below 608 and the second jumbo frame of a flow within
       its lane can be dropped. A flow keeps the pages it was granted while
       the store was emptier.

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
   * - ``top_line_rate``
     - At 64 B frames that all read their context from HBM, ingress stalls
       about 5,000 cycles and 96.7 to 97.2 Gb/s is taken. ``hd_ftab`` runs
       out of its 64 context tags, because a tag is held over the whole HBM
       latency of 150 to 400 ns and not only its mean. A trial with 128 tags
       took 104.2 Gb/s but still stalled 1,176 cycles, at the flow table's
       join queue and the memory interface's context port. The IMIX and
       9,000 B phases of the same test take 101.1 and 100.0 Gb/s without a
       stall.
   * - ``top_rejoin_span``
     - Passes in the simulator. In Verilator all 280 frames of each sweep
       arrive before the key-line write that the test watches on the HBM
       port, so the test's own check that its sweeps reach across the write
       fails and the race of DR-1 is not shown there. No record or counter
       differs from the model. The cause, in the test's placement or in the
       Verilator build of the block, is not found.

5 Targets missed or not yet measured
====================================

The targets of the requirements listed below are missed or have not been
measured. None has been rewritten or waived.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Use case 1 at 64 B frames
     - Missed: 96.7 to 97.2 Gb/s with about 5,000 stall cycles against
       100 Gb/s with none (``make test T=top_line_rate``). Section 4 gives the
       cause. Two designs were tried, 64 tags and 128 tags, and the best
       figure is 104.2 Gb/s taken with 1,176 stall cycles.
   * - Timing of the full design
     - ``make synth`` has not been run on ``hd_top``, so 425 MHz at the
       ASAP7 slow corner is not shown for the whole block. Synthesis of
       ``hd_ftab``, ``hd_egress`` and ``hd_host`` on their own has given no
       figure yet.
   * - Timing of the units
     - Before repair, with ideal clocks, ``hd_engine`` misses the clock by
       32.7 ps (total -98.5 ps) on three paths: the 64-bit idle time
       ``now - last_time`` of a lane (-32.7 ps), the window difference of
       ``hd_tcp`` stage 1 (-20.4 ps) and its new window edge (-9.9 ps)
       (``make synth TOP=hd_engine``). ``hd_pbuf`` misses by 529.4 ps from
       an engine read request through the arbiter and write-queue lookup
       (``make synth TOP=hd_pbuf``), and ``hd_mem`` and ``hd_bind`` by 838 ps
       and 6 ps. The estimate after repair meets the clock for each of them,
       with 52 ps, 0 ps, 38 ps and 96 ps to spare. ``hd_cmgr`` meets it
       before repair with 232.1 ps to spare (``make synth TOP=hd_cmgr``). No
       unit has been routed, so the slack is not known at either corner.
   * - Use cases 2 to 6
     - Not run. The top-level tests cover parts of them (malformed input,
       corner cases, reset, a fast flow and the page share), but no test
       runs a use case at its stated load.
   * - CI time
     - The aim of ten minutes for ``make lint test elab`` is missed. One run
       of the CI script on a fresh clone took 59 minutes on 8 cores. The
       top-level tests build the block once per table size in Verilator and
       once per test in the simulator, and the Verilator builds compile each
       of the 20 engines separately.
   * - Coverage
     - The coverage target (90% of lines and branches, and the test plan's
       cover points) is not built.
   * - Formal proofs
     - The formal target is not built. The ownership and per-flow order
       proofs at two engines of two cells and four flows have not been run.
       The Murphi models of ``make model`` check the protocol but are no
       substitute.
   * - Mutants
     - The mutant target and its table of 30 one-line faults are not built.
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
   * - Slot-changing write-backs one at a time
     - ``hd_ftab`` runs inserts, deletes and half-open writes one at a time,
       about 10 cycles per insert, and a relocation holds the others back.
       Traffic made only of new flows is not taken at line rate.
   * - Relocation search
     - A relocation follows one random path of up to four moves instead of
       searching every path, which left 2 of 4,096 inserts refused at load 0.5
       (``make test T=ftab_fill``).
   * - Relocation beside control tasks
     - A control task whose lookup is already on its way to ``hd_cmgr`` is
       not seen by the residency check, so a move in that window makes the
       task find ``CTX_UNTRACKED`` instead of the moved record.
   * - Half-open table size and limits
     - A half-open entry takes 704 bits, so the table needs 2.75 MB against
       the 2 MB budget. A handshake that lasts over 4.29 s or carries over
       64 KB before it completes is restored wrongly from the table.
   * - Control task time stamps
     - Lookups injected for control tasks carry time stamp 0 and direction 0.
   * - Full-size table clear
     - A table clear at full size takes about 256K cycles (0.6 ms).
   * - Context tag release
     - A context tag is freed when its delivery leaves the delivery buffer,
       not when its last line enters it, which holds tags a few cycles longer
       than the budget assumes.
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
   * - Reuse flow-end record
     - When the half-open context wins an R6 reread inside an engine, no
       flow-end record with reason reuse is written for the old record,
       because the engine has no path to request it.
   * - Register slave ready after reset
     - The AXI4-Lite ready outputs are the reset input ANDed with internal
       state, so they are not taken straight from a register. The reset rule
       (an access in the first cycle after reset is taken) needs that path.
   * - Load number fan-out
     - The load number goes from ``hd_host`` to the 20 engines without a
       register stage on the way, which is a timing risk in the layout.
   * - Untracked counter
     - The statistics record carries one untracked pulse per cycle, so the
       engines' untracked frames wait in a short backlog in ``hd_top`` before
       they are counted.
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
     - During development most top-level tests were run in the simulator
       only. Each runs in Verilator in ``make test``.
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
     - The half-open replacement rule is covered by the flow table's unit
       test ``ftab_flood``. No top-level test floods the block with SYNs.
