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
No simulation test is registered as failing (section 4). Work may land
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
   * - Table rebuild after reset
     - The on-chip fingerprints and the half-open table are not rebuilt from
       the records in HBM after a reset. Software must clear the table, so
       every flow is forgotten, and established TCP flows are untracked
       (POLICY.UNTRACKED_VERDICT) until they end.
   * - Retained copy of SYN payloads
     - The payload of a SYN is scanned and not retained. Retaining it needs
       the half-open table to keep each direction's retainer, scan page and
       acknowledgement distance, and its replacement and sweep to free them.
       Neither is built, so a retainer taken for a SYN would be lost when its
       context is written to the half-open table. A resend of the payload as
       data lies below the acknowledgement point and is stripped, so a client
       whose SYN payload the server did not take can't get those bytes
       through, and its connection stalls (``engine_ret_syn``).
   * - Timer tail blocks
     - ``hd_age`` does not gather each tick's entries in an on-chip tail
       block of 64 B per tick (256 KB in macros). Every append goes through
       the write queue of eight lines, where appends to a queued block are
       merged, and a fired tick's head blocks are read back from HBM. In
       ``make test T=age_notice_rate`` a new flow costs the timer port 0.15
       block line writes and no field write, against the eighth of a block
       per flow of the architecture. In ``top_new_flows`` the 10,000 new
       flows cost 21,430 HBM write beats, 2.14 per flow with the key and
       state lines.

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
     - A span that becomes non-empty after its flow's last wheel visit is
       released only at the next visit. An in-order segment of a holding flow
       whose append reached a new retained page, and which the segment store
       then answers CONFLICT, empties its direction's span, because the store
       can't free only the pages an append added. Later retransmissions of
       that span's bytes are stripped, and the reference model, which takes
       the append back exactly, expects them compared.
   * - SYN-ACK of a SYN payload
     - A SYN-ACK that acknowledges the SYN's payload (an acknowledgement above
       the initiator's ISN plus one) does not match the handshake rule of
       ``hd_tcp``, so the responder's ISN is not taken and its data is
       forwarded unscanned, as for a direction whose handshake was not seen.
       This was found by reading the RTL, and no test covers it.
   * - Held-frame comparison order
     - Held frames are compared only with their neighbour in a run. After a
       frame is dropped ahead of the one it differs from, the next frame is
       not compared with the frame before the dropped one, which was already
       delivered, and a dropped frame can reach the lane before a kept frame
       with a lower sequence number. Pair order uses the 40-bit arrival time,
       so two frames held more than 2^39 ns apart are ordered wrongly.
   * - Cell left draining
     - A write-back done that reaches ``hd_cmgr`` while a lookup in flight
       has matched the cell, with no references held, clears the write-back
       and keeps the cell. If the page limit then drops that lookup at
       commit, nothing joins the cell, and it is neither written again nor
       removed until its flow returns. A reference returned after the
       write-back command was taken then leaves the newest context unwritten.
       The bounded check of ``make formal`` (job ``drain``) finds it with
       free page counts. No simulation test has reached it, and no fix is
       built.
   * - Refused insert of a holding flow
     - A flow whose insert is refused while it holds segments has no task,
       so its held frames are freed unsent and one eviction record of reason
       5 is written. If a frame rejoins the cell during the refused
       write-back, the cell keeps a holder index that the store has already
       drained, and its next request is answered as if the flow held
       nothing.
   * - Holder lost at a half-open write-back
     - A half-open entry keeps no holder, and a refused insert leaves the
       flow's half-open entry in place. A TCP flow refused on reaching
       ESTABLISHED takes its next segments with the context held there,
       and when that context holds segments and goes back to the half-open
       table, its holder index is lost. The holder's frames are then never
       sent or announced until an eviction at the watermark finds the
       holder, and the flow's next segment above the scan point opens a
       new holder. In a run of ``top_reasm_cut`` before the faster notice
       path of ``hd_age``, when the flow table refused 131 inserts, 20
       holders were lost this way and only 1 refused insert named a holder.
       Releasing such a
       holder from ``hd_bind`` when the half-open write-back is answered
       was tried and not kept, because it drops every segment that such a
       flow holds at once, with one eviction record per write-back
       (``top_reasm_attack`` wrote 61 eviction records where the model
       expects 17). The fix belongs to the half-open entry or to the
       refusals themselves.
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

No simulation test is registered with a known-issue reason (``_KNOWN`` in
a ``tests.mk``), so every test that ``make test`` runs must pass. The formal
job ``drain``, which fails, is listed in section 5.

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
     - Met at the ports. ``make test T=top_ret_both`` takes 64 B frames that
       carry payload both ways at 100.01 Gb/s without an ingress stall and
       forwards all 6,000 of them. In the lane, the append and then the
       acknowledgement of such a frame are sent one after the other, and the
       acknowledgement's answer is awaited only before the verdict, so it
       overlaps the scan. With the store answering after 40 cycles,
       ``make test T=engine_ret_rate`` measured 133.9 cycles per frame and
       lane before that overlap, above the 114 of line rate, and measures
       111.4 with it. The store's own answer times under load are not
       measured.
   * - Timing of the full design
     - ``make synth TOP=hd_top`` was tried twice and gave no figure. The first
       run stopped when the machine, shared with other jobs, ran out of
       memory at about 7 GB. The second ran for 11 minutes, reached 15.6 GB
       in the mapping step, and was stopped to free the machine for the CI
       run. About 20% of its gates came from RAM wrappers built of
       registers and 18% from the read multiplexers of such wrappers, so
       425 MHz at the ASAP7 slow corner is not shown for the whole block.
   * - Timing of the units
     - Before repair, with ideal clocks, ``hd_mem`` meets the clock with
       23.5 ps to spare, and with 39 ps in synthesis's estimate
       (``make synth TOP=hd_mem``). It missed by 49.9 ps at the
       previous-block register of the write issue stage before its three
       128-way arbiters were changed to carry each requester's fields with
       the grant and the block decrement was split over two stages. Its
       closest paths run from the registered read room through the delivery
       pick into ``d0_last`` (23.5 ps) and back into the room (45.2 ps). The
       write issue paths keep more than 72 ps.
       ``hd_ftab`` with 16 movers misses by 526.1 ps before repair and by
       78 ps in synthesis's estimate (``make synth TOP=hd_ftab``, 808,708
       cells and 118,736 registers). Before repair its worst paths run from a
       mover's victim registers through the compare of the victim's other
       bucket with the 96 mover locks into the claim (526.1 ps), and from the
       insert queue's read pointer through the head decision into the work
       stage (482.1 ps). The estimate's latest path runs from the work stage
       into the first stage of the half-open table.
       ``hd_age`` misses by 284.2 ps before repair at 1,064 endpoints and
       meets the clock with 2 ps to spare in synthesis's estimate
       (``make synth TOP=hd_age``, 82,864 cells and 19,423 registers). The
       pick of a visit's arm among the 64 visit registers, which missed by
       1,142 ps, now ends in an arm register, and the head RAM's read
       address comes from a registered take stage. Most of the paths left
       end in 64-bit sums: from the TICK_NS input into ``next_fire``
       (284.2 ps), within a quotient stage of the tick division (204.8 ps),
       from the registered teardown notice through the byte counts into
       ``event_rec`` (168.5 ps), from the ``cfg`` input through the table
       line base into the memory request (121.1 ps), from ``judge_timeout``
       into ``deadline`` (120.3 ps) and from the record read's data into
       ``judge_last`` (113.5 ps). The head update of stage B misses into
       ``forward_head`` by 190.5 ps, and into the head RAM's write port by
       11.7 ps at 640 endpoints. The run before the freed-block register,
       the two-cycle start of the time base and the per-stage copies of
       the period were added missed by 181.4 ps at 474 endpoints, with
       different adders on the same sums. These figures predate the wheel
       horizon, the timeout divider of insert notices and the chains' entry
       counts in the head RAM, and synthesis of ``hd_age`` was not run
       after them. With ``engine_index``
       tied to a constant as in ``hd_top`` (``make synth TOP=hd_engine_tied
       FLIST='rtl/common/common.f rtl/common/prims.f rtl/engine/engine.f
       syn/engine_tied.f'``), ``hd_engine`` misses by 199.8 ps before repair
       at 264 endpoints and meets the clock by 14 ps in synthesis's estimate.
       Its worst paths run from ``dlv_q`` of ``hd_engine_store`` through a
       chain of full adders into the storage of the delivery queues
       (199.8 ps, 224 endpoints), in both lanes from the record RAM's read
       data through a chain of full adders into ``event_rec`` (100.6 ps), and
       in ``hd_tcp`` into ``s2_sender`` (77.9 ps) and ``s0_data_end``
       (65.5 ps).
       ``hd_bind`` misses by 154.9 ps before repair, from the ``cfg`` input
       through the adder of the table line base into ``u_wb.entry``, and
       meets the clock by 107 ps in the estimate. ``hd_pbuf`` misses by
       92.2 ps before repair, from the ``seg_wr.wr_last`` input to the write
       data of the descriptor store macros, and meets it by 129 ps in the
       estimate. ``hd_parse`` meets the clock with 203.2 ps, ``hd_cmgr`` with
       270.7 ps, ``hd_ret`` with 70.2 ps, ``hd_egress`` with 134.6 ps and
       ``hd_host`` with 90.9 ps, each by ``make synth TOP=<unit>``. Both
       missed paths of ``hd_bind`` and ``hd_pbuf`` start at an input port,
       which carries a fifth of the period as input delay. ``hd_seg`` missed by 1,169 ps
       before its timing changes, and the later runs of the whole unit ran
       out of memory on the shared machine. Synthesized alone
       (``make synth TOP=<module> FLIST='$(RTL.seg)'``), ``hd_seg_hold`` and
       ``hd_seg_readback`` meet the clock on every path between registers
       and miss it by 25.0 ps and 71.2 ps only from an input port that a
       register drives in the unit (Hiddenite-DPI Architecture, section
       7.2), while ``hd_seg_chunks`` and ``hd_seg_classes`` meet it. The
       paths between these modules inside ``hd_seg`` are not measured. No unit has been
       routed, so the slack is not known at either corner. Slack before
       repair moves with unrelated changes in a unit, so every figure holds
       only for the tree it was taken from.
   * - Use cases 2 to 6
     - Use case 2 runs as ``top_reasm_cut``, which passes. Use
       case 3 runs as ``top_reasm_attack``, which passes with an attack
       share of 40.3%, 14 eviction records and no ingress stall. It runs 177
       connections instead of 10,000 and peaks at about 300 held chunks
       against a watermark of 16,384, because the simulator can't fill 256K
       chunks in the time of a test, so eviction at the watermark is not
       reached at the top level. Use case 4 runs as ``top_syn_flood`` with
       100,000 established flows and passes. Use case 5 runs as
       ``top_accounting`` and use case 6 as ``top_malformed_policy``, both
       passing.
   * - CI time
     - Missed. The last run of ``.ci/run`` on a fresh clone with 8 cores
       and an empty HOME passed in 45.8 minutes. ``make lint test elab``
       took 42.7 minutes and 241.6 processor minutes (181 runs passed, none
       failed, 2 known issues failed), ``make mutants`` 42 s and ``make
       formal`` 2.3 minutes. The run before it took 44.1 minutes and 266
       processor minutes for 167 runs. Every whole-block run spends 13 to
       20 s compiling and 65 to 100 s on its first 6,000 cycles, even when
       idle, and keeps two cores busy. Seventeen of the top-level tests that
       pass share two simulations (Hiddenite-DPI Verification, section
       3.4.1), which pay that start once each. In that run the first test of
       each group took 456 s and 723 s and the others 14 s to 539 s.
       Twenty top-level runs still run alone, each with its own start: the
       four that bind the fingerprint preload into the harness, the tests
       with a known issue, and twelve tests whose group run was stopped after
       the simulator slowed during ``top_reload_wrap``. Whole-block runs take
       up to 6.5 GB and a group up to 7.1 GB, so three run at once here. The
       ten-minute aim for ``make lint test elab`` and the 20-minute aim for
       the whole script are missed, and a machine with 2 cores, on which one
       whole-block run fits at a time, is expected to need about two hours.
   * - Coverage
     - The coverage target (90% of lines and branches, and the test plan's
       cover points) is not built.
   * - Formal proofs
     - ``make formal`` proves the chunk allocator, the binder's completion
       order and its single write of each write-back command by k-induction
       (Hiddenite-DPI Verification plan, section 8). The ownership and
       per-flow order of ``hd_cmgr`` at two engines of two cells and four
       flows are checked only to a bound of 18 cycles from reset, because the
       k-induction did not converge, so the full proof is not built. That
       check finds a cell that stays DRAINING with no write-back in progress
       (job ``drain``, which fails and is registered as a known issue in
       ``dv/formal/known.mk``). A write-back done that arrives while a
       lookup in flight has matched the cell with no references clears the
       write-back, and if that lookup is then dropped by the page limit, no
       lookup joins and the cell is neither written again nor removed until
       its flow returns. The page counts are free in that check, and the
       unit's RTL is unchanged. The read tags of ``hd_mem`` are not proved,
       because its sizes are package constants with no parameter. The Murphi models of
       ``make model`` check the protocol but are no substitute. The
       simulation checkers of the proofs run in ``seg_chunks`` and the
       ``bind_*`` and ``cmgr_*`` tests, in the simulator only.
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
     - The timer region holds two entries per slot, and stale entries (a
       moved or deleted flow's old entry) leave within one horizon. A
       WHEEL_HORIZON above 0.32 s, or a close rate above 37M per second,
       can still exhaust it. An entry that finds no free block is lost and
       its flow is never expired or swept, and the loss is counted in
       WHEEL_NO_BLOCK and reported with an error record. The pool was not
       driven to exhaustion in a test.
   * - Timer region errors
     - A block read that fails four times loses the rest of its chain, and
       on the free chain it loses the rest of the free blocks, with one
       error record. The retries were not exercised by a test with injected
       read errors. A record read error drops the entry. ``hd_age`` ignores
       write responses, and a failed timer write is seen only in ERR_STATUS.
   * - Wheel visit rate
     - A tick's list is two chains, and up to eight chains are walked at
       once, each one block at a time, seven entries per HBM read latency.
       64 visits are in flight, 32 of them reading records. A tick whose
       chains take longer than that makes later ticks late.
   * - Wheel entry stamps
     - An entry is told from the older entries of its slot by its flow ID
       and a stamp of 9 bits, the low bits of the position when the flow
       table wrote its key line, and a visit's arm keeps the stamp. An
       insert that overwrites its own record in the tick of the earlier
       write gets the same stamp. An older entry
       still in the wheel whose flow ID and stamp both match, such as that
       of a flow moved away and back to its slot a multiple of 512 ticks
       later, stays live beside the new one, and the flow is then visited
       twice per timeout until its slot changes owner again. The extra
       visits send no task that the flow's own record does not call for.
   * - Extra visits
     - A move places the entry at the next tick, because the moved record's
       last time is not in its notice, so a move costs one record read
       beyond one per timeout. An insert whose notice waits past a tick's
       fire is placed up to one tick late. A renumber task is sent to a flow
       that a frame has already renumbered when the visit read the older
       number.
   * - Closing timeout after a FIN
     - Write-backs don't touch the wheel, so a FIN that moves an ESTABLISHED
       flow to TIMEOUT_CLOSING takes effect at the flow's next visit, up to
       one horizon later, and an idle half-closed flow then expires up to
       one horizon after its closing deadline.
   * - Moves behind a crowded tick
     - A moved flow joins the next tick, but its block read and visit wait
       behind the entries of a crowded tick already queued. In
       ``make test T=age_tick_burst``, where 1,500 entries come due in one
       tick, flows moved while that tick was read expired up to 10,380 ns
       (five ticks) after their move plus one tick.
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
     - Inserts that need a move run in 16 movers beside the write-back
       pipeline. Each one-move insert holds a mover and a write-back ID for
       about 350 cycles, so the binder's 16 IDs bound such inserts, which are
       taken at 0.051 per cycle against the 0.032 needed at load 0.5
       (``make test T=ftab_burst``). A victim whose other bucket a younger
       mover holds is passed over after 511 cycles, so two chains that need
       each other's buckets can still leave an insert without a place. While
       the head of the queue waits for a mover or a locked bucket, the port
       waits up to 1,023 cycles before it refuses. Refused inserts raise no
       event and set no ERR_STATUS bit.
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
     - ``hd_seg_commit.sv`` holds 629 lines of logic, ``hd_ftab_op.sv``
       about 790, ``hd_ftab_slow.sv`` about 680 and ``hd_engine_lane.sv``
       over 1,000, and ``hd_ret.sv`` 626 lines of code, past the split of
       about 600 lines of logic that the house style sets.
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
       self-test. The Interface specification has no register that sets the
       segment store's size or watermark, and ``hd_top`` has no parameter,
       so a top-level run can't lower the watermark either.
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
