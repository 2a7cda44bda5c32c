.. =============================================================================
.. design_review.rst: review findings, fixes and covering tests
.. =============================================================================

=============================
Hiddenite-DPI Design Review
=============================

1 Reviewed design
=================

The plan of the block was reviewed ahead of its design work. The review had
the requirements and the plan only, and it tried to break the plan by working
concrete cases through it step by step: operations that meet on the same
state, full queues, errors and resets in mid-operation. It also recomputed the
bandwidth, capacity and buffer budgets. A finding was kept only when a failing
case showed it.

Every fix now stands in the Hiddenite-DPI Architecture or the Hiddenite-DPI
Interface specification. A later change of the architecture is reviewed in the
same way, and its findings are added to this table.

The architecture was changed after the first build: contexts are delivered in
completion order with tags freed at data arrival, slot-changing write-backs
are pipelined, an in-order segment is compared with one held frame at a time,
an RST acts only at the scan point, and forwarded TCP payload is retained
until it is acknowledged. The changed parts were reviewed in the same way, and
DR-21 to DR-25 are that review's findings.

After the second build the plan was changed again. Its on-chip budget now
counts the chunk state of the segment store and every field of a half-open
entry, a TCP context whose insert is refused waits in the half-open table,
contexts in a handshake state neither hold nor retain, the flow table writes
the wheel stamp with the key line, and wheel entries are placed at their
timeout within a horizon. DR-26 to DR-30 are the findings of that review.

2 Handling of findings
======================

A finding is closed when its fix is in the architecture or the specification
and a registered test or run covers its failing case. A finding without a full
fix is a listed weakness of the specification and also appears in the known
issues. The column "covered by" names a test as registered with ``make test``
(``make test T=<name>``) or a make target. Where the covering test does not
exist yet, the row says "not yet covered" and why. The top-level tests
(``top_*``) run the whole block against the reference model. A test that
fails on a listed weakness is registered as a known issue.

The context ownership protocol was also checked with two Murphi models
(``make model``), before and beside its RTL. The pipeline model broke the first
lookup pipeline in three ways, and the fixes are part of rules R1 and R3. Each
counterexample is a directed case of ``cmgr_model_cases``.

The severities used in the table are defined below.

============= =================================================================
Severity      Meaning
============= =================================================================
critical      a budget that the plan could not meet at the required load
high          a missed scan, corrupted state or hang that traffic can cause
serious       a stall of every flow under attack load
medium        a wrong result after a rare event (port reuse, a memory error)
departure     a figure of the requirements that the design changes
============= =================================================================

3 Findings
==========

Each finding is listed below with its failing case, severity, fix and the test
or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 14 30 8 28 20

   * - Finding
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR-1 Rejoin during an insert or a delete
     - The first write-back of a new UDP flow is an insert. A second packet
       rejoins the draining cell, and its write-back, still without a slot,
       inserts the key again, so lookups find the older of two records. After
       a delete, a rejoined packet can reuse a slot that another flow's insert
       has just taken.
     - high
     - A write-back that changes slot ownership returns its result to the
       cell before the next write-back starts (R3, R4). A cell rejoined after
       a delete inserts normally, and an insert that finds its own key
       overwrites it.
     - ``make model`` (ownership), ``ftab_insdel``, ``bind_writeback``,
       ``top_rejoin``, ``top_rejoin_span`` (a late frame in every cycle
       around the key-line write of an insert and of a delete, checked to
       fall on both sides of it). In Verilator the sweeps of
       ``top_rejoin_span`` were counted on one side of the write because of
       a testbench race, now fixed but not yet rerun there, so the race is
       shown in the simulator only.
   * - DR-2 Superseded write-back and a lookup in flight
     - Write-back W1 waits for the write port while a pure ACK rejoins,
       finishes and releases, and W2 queues behind W1. Acceptance of W1 at
       count zero removes the cell, so the next read misses W2. A lookup can
       also match a cell that is released and removed in the next cycle, and
       then join a free cell.
     - high
     - A released bit per cell, set by every reference return, lets only a
       write-back issued after the last return remove the cell (R3).
       Removals are forwarded to lookups in flight, and a matched cell is
       pinned until its lookup commits (R1).
     - ``cmgr_superseded_wb``, ``cmgr_last_reference``,
       ``cmgr_model_cases``, ``make model`` (lookup_pipe and ownership),
       ``top_wb_throttle`` (the HBM write port closed for 200 to 600 cycles
       while pure ACKs rejoin), and ``make formal``, which proves the
       ownership of ``hd_cmgr`` (jobs ``hd_cmgr prove`` and ``hd_cmgr
       drain``, Hiddenite-DPI Verification, section 8.5).
   * - DR-3 Changed retransmission below the scan point
     - A harmless segment whose TTL expires one hop past the block is scanned
       and forwarded, then dies. A retransmission of the same range carries a
       pattern and lies below the scan point, so it is forwarded without scan
       or compare and the receiver accepts it.
     - high, fixed
     - A minimum TTL and hop limit (MIN_TTL, error class TTL) stops such
       first copies before they reach a context. Bytes at or above the
       acknowledgement point and below the scan point are compared with the
       retained copy of DR-16, and a changed copy is dropped with a conflict
       alert.
     - ``parse_rate`` and ``parse_stall`` (frames below MIN_TTL take class
       TTL), ``top_retransmit`` (the changed copy is dropped with a conflict
       alert).
   * - DR-4 Slot-addressed wheel entries and evictions after a relocation
     - A relocation moves flow F from slot A to B and puts G in A. F's wheel
       entry reads A, finds G's timer field and drops itself, so F never
       expires. An eviction by slot A evicts G instead of F.
     - high
     - Wheel entries and tasks carry the slot and the flow ID. Relocation
       moves only flows that are not resident and hold no segments, and
       re-arms the moved flow's entry. A holder leaves its bucket when its
       eviction is issued, and teardown, a refused insert and untracking
       release held frames first.
     - ``ftab_task`` (a task whose flow ID no longer matches the slot is not
       injected), ``ftab_reloc``, ``top_expiry_race`` (flows moved while the
       wheel visits and expires their neighbours, each expiring once at its
       deadline), ``top_reasm_evict`` (relocation beside an eviction), which
       fails as a known issue, so eviction beside relocation has no passing
       test.
   * - DR-5 Port reuse against an old record
     - An abandoned connection leaves its record in HBM. The 5-tuple is
       reused, the handshake completes in the half-open table, and the ACK
       finds both contexts. The old record wins, so the new connection is
       checked against old sequence numbers.
     - medium
     - A frame that completes the half-open handshake makes the half-open
       context win. The old record ends with one flow-end record (reason
       reuse), and the new context takes its slot. Any other frame keeps the
       HBM record and raises a half-open-lost alert.
     - ``ftab_reuse``
   * - DR-6 Expiry racing a packet
     - An expiry task queued behind a packet of its flow finds the flow
       active and does nothing, and its wheel entry is used up, so the flow
       never expires again. In the other order the teardown frees the slot
       while a rejoined packet still uses it.
     - high
     - The wheel entry stays until the expiry task reports back and is
       re-armed when the flow was active. R4 covers the rejoin.
     - ``bind_writeback`` (expiry outcomes), ``engine_expiry_rejoin`` (a
       frame on a cell ended by its teardown snapshot starts a new flow),
       ``top_expiry_race`` (a packet in every cycle from the expiry task's
       read of the key line to 639 cycles after it, each counted once; its
       race phase passes, and the test fails on the count field of three
       table-full records in its relocation phase).
   * - DR-7 One fast flow stalls the stream
     - A 10 Gb/s flow of 1,500 B frames needs 3.4 us of lane time for every
       1.23 us of arrivals. Its tasks fill its engine's queue, the next
       append blocks, and lookup, parsing and ingress stop for every flow.
     - high
     - A cell holds at most 16 references, and a frame over the cap is
       dropped and counted (R9). The task queue holds 16 tasks for each cell,
       so it never fills.
     - ``cmgr_rules`` (the 17th reference is dropped), ``top_fast_flow``
       (one flow far above its lane beside other traffic, no ingress stall,
       other flows unharmed), ``top_page_share`` (four 10 Gb/s flows of
       9,000 B frames, DR-18).
   * - DR-8 HBM write error leaves a stale record
     - A write-back gets an error response after its cell has left. Reads no
       longer match it in the write queue, and the next lookup loads the old
       record with an OKAY response.
     - medium
     - A poisoned-address table is checked like the write queue, and a match
       takes the read-error path. Failed segment writes count as skipped
       ranges, and relocation moves are issued one response at a time.
     - ``mem_error``, ``mem_random_error``, ``ftab_lookup`` (a poisoned line
       gives an untracked context), ``top_mem_errors`` (a failed state-line
       write after the cell has left, poisoned reads and a read error
       response), ``seg_errors`` (a held frame whose chunk line is
       poisoned, as a failed segment write leaves it, comes back as a
       skipped range). Errors during relocation are not covered, because no
       test injects them, and no top-level test fails a segment write.
   * - DR-9 SYN on an existing flow opens a fresh context
     - A spoofed SYN for an established flow that is not resident misses the
       directory and the half-open table and gets a fresh context without an
       HBM read. The flow's next data frames join that cell and are handled
       as data before a handshake.
     - high
     - The first frame other than a SYN or SYN-ACK that joins such a cell
       reads HBM and waits for it (R6). The rule of DR-5 decides which
       context wins.
     - ``cmgr_rules`` (the first ACK after a SYN rereads), ``ftab_reread``,
       ``ftab_reuse``. The spoofed SYN at the top level is not yet covered,
       because its top-level test is not written yet.
   * - DR-10 Use case 3 overruns HBM
     - At 64 B frames with 40% held, a 256 B chunk write and read per held
       frame plus 128 B write-backs need 34.3 GB/s of writes and 35.4 GB/s of
       reads against 27.2 GB/s each way. The frame store fills in about
       74 us.
     - critical
     - Chunks are written and read only for the beats a frame uses. A record
       is a key line written at insert and a state line written at each
       write-back. Overlaps are compared in ``hd_pbuf`` at read-back, and a
       held segment is dropped when the segment write share is spent. Writes
       fall to 13.3 GB/s and reads to 24.6 GB/s.
     - ``bind_writeback`` (a write-back of a flow with a slot is one 64 B
       state-line write), ``top_reasm_attack`` (use case 3), which fails as a
       known issue, so the bandwidth of use case 3 is not shown.
   * - DR-11 Table capacity and reads at 4M flows
     - With single-slot choices, 4M flows in 8M slots leave 21% or more of
       the flows in their second choice, inserts fail 2.2% of the time even
       with four moves, and a lookup needs 1.41 reads (26.9 GB/s). Tags held
       until context delivery need 70 at 400 ns even at 1M flows.
     - critical
     - Two hash choices of two-slot buckets, with an on-chip 4-bit
       fingerprint per slot, so a lookup reads only the matching candidates
       under one tag (about 1.09 reads). No relocation hint is kept, and a
       tag is freed when its data enters the delivery buffer.
     - ``ftab_fill`` (a scaled table filled to load 0.5, printing refused
       inserts and reads per lookup), ``top_line_rate`` (1M flows, prints
       the peak outstanding reads).
   * - DR-12 Host ring overload under attack
     - Repeated conflicting overlaps at 59.5 Mpps produce 7.6 GB/s of 128 B
       alerts, above the 6.8 GB/s host port. Evictions and hits at attack
       density also exceed it, and the backpressure stalls every flow.
     - serious
     - Alerts pass a rate limiter that counts the suppressed ones. No
       eviction starts when the holder table is full and the largest holder
       has fewer than 64 chunks. Hits are written as per-task blocks of
       4-byte entries. Hits, evictions and flow-end records stay lossless,
       and the specification states the supported hit density.
     - ``host_limiter``, ``host_rings``. The alert storm and the hit density
       at line rate are not yet covered, because their top-level tests are
       not written yet.
   * - DR-13 Read-back drains the frame store
     - At 9,000 B line rate about 1,120 pages are in use. A filled hole
       releases up to 1 MB through one lane, and read-back limited only by
       free pages takes the other 925 pages, so ingress stalls. One eviction
       at a time frees chunks 12 times slower than an attack fills them.
     - serious
     - 1,130 pages are kept for ingress, read-back runs two frames ahead of
       the lane (three for at most 11 read-backs whose held frames overlap,
       which keeps the read-back within the 918 pages beside the reserve),
       and up to 12 read-backs and evictions run at once.
     - ``pbuf_back_reserve`` (a reservation waits below the 1,130-page
       reserve), ``top_reasm_fill`` (three held 4,000 B frames filled beside
       9,000 B frames, scaled down from 1 MB).
   * - DR-14 Frame store size
     - 128 KB holds 512 pages, but use case 1 at 9,000 B frames keeps about
       1,120 pages resident while they are scanned.
     - departure
     - ``hd_pbuf`` holds 512 KB in 2,048 pages. The requirements' 128 KB is
       a sizing, not a target, and the throughput target stands.
     - ``pbuf_exhaust`` (all 2,048 pages fill before ingress is held),
       ``pbuf_rate``, ``top_jumbo_pages`` (100.0 Gb/s of 9,000 B frames with
       no stall and a peak of 1,134 pages on a scaled table),
       ``top_line_rate``.
   * - DR-15 In-order segment over three held frames
     - The scan point is 1000, and frames of 100 B are held at 1100, 1200 and
       1300. A legal retransmission of 1000 to 1399 must wait until all three
       are read back for comparison. Read-back runs only two frames ahead of
       the lane and the lane can't start before the comparison, so the
       segment waits forever. Reading every overlapped frame at once would
       need up to 99 pages per flow, so twelve such flows need 1,188 pages
       against the 918 left beside the ingress reserve, and reassembly stops.
     - high
     - The segment is compared with one overlapped held frame at a time. The
       frame is read back, compared and its pages freed, and it is read again
       when the lane reaches it (Hiddenite-DPI Architecture, section 7).
     - ``seg_compare3``, ``seg_compare64`` and ``seg_compare12`` (twelve
       flows at once) at the unit level, and ``top_reasm_directed`` at the top
       level, which fails on other points (Hiddenite-DPI Known Issues,
       section 4).
   * - DR-16 Changed retransmission after a PAWS discard
     - Both ends use TCP timestamps. The first copy of a range carries an old
       timestamp, is scanned and forwarded, and is discarded by the receiver
       under PAWS. A second copy with a current timestamp carries a pattern
       and lies wholly below the scan point, so it reaches the receiver
       unscanned.
     - high
     - Forwarded payload is kept in the retained store until it is
       acknowledged, and bytes below the scan point and at or above the
       acknowledgement point are compared with it. A difference drops the
       frame with a conflict alert. A copy wholly below the acknowledgement
       point is forwarded with its payload removed (DR-22, Hiddenite-DPI
       Architecture, section 7.1).
     - ``top_retransmit`` (a copy with a drop pattern below the scan point
       dropped with one conflict alert, an equal copy forwarded, and a
       changed copy after the acknowledgement forwarded stripped and checked
       by Scapy).
   * - DR-17 RST ahead of the data
     - The scan point and the receiver's next byte are 1000. An RST at 2000,
       inside the window, tore the flow down and freed its slot. A receiver
       that follows RFC 5961 ignores it and keeps the connection, so the data
       1000 to 1999 found no record and took the untracked verdict, unscanned
       when that verdict is forward.
     - high
     - An RST tears the flow down only when its sequence number equals the
       scan point of its direction. Any other RST is forwarded and leaves the
       flow's state alone (Hiddenite-DPI Interface, sections 3.5 and 7).
     - ``engine_rst_ahead``, ``top_rst_ahead``
   * - DR-18 Fast flows filling the frame store
     - A 9,000 B frame takes 36 pages, so 16 references let one flow hold
       576 pages. Four flows of such frames at 10 Gb/s each outrun their
       lanes, reach the cap and want 2,304 pages together. The store runs
       out, ingress stalls and benign frames are lost upstream.
     - serious
     - Besides the reference cap, a flow's queued pages are limited to one
       eighth of the pages now free, and its frames above the share are
       dropped and counted (Hiddenite-DPI Architecture, rule R9).
     - ``cmgr_page_limit``, ``top_page_share``
   * - DR-19 New connections during a SYN flood
     - At 120 Mpps of random SYNs an entry of the half-open table lasts about
       273 us. A client with a 20 ms round trip loses its entry before its
       ACK, so the connection is untracked and, with the forward verdict,
       never scanned.
     - high
     - Entries still in SYN_SENT are replaced before answered ones, and an
       entry lost before the SYN-ACK is rebuilt from the SYN-ACK with the
       initiator's window scale taken as 14 (Hiddenite-DPI Architecture,
       section 5.3).
     - ``ftab_flood`` (an answered entry outlives twelve SYNs in its set; it
       fails on the previous replacement rule), ``engine_synack``,
       ``top_syn_flood`` (connections opened during 120 Mpps of SYNs).
   * - DR-20 Stale automaton state after a reload
     - Flow F is idle in HBM in state 700 of image A. After a load of image
       B, state 700 means that three bytes of another pattern were seen, so
       F's next byte can report a hit that never occurred, or F follows
       rows of A that B doesn't use.
     - high
     - The state line holds the load number under which it was saved. A
       task on a context with another number restarts both directions at the
       root (Hiddenite-DPI Interface, sections 4.2 and 10.2). The number has
       8 bits, and the sweep that would stop it from aliasing after 256 loads
       waits for the timer wheel, which is a listed known issue.
     - ``engine_reload``, ``top_reload``, ``host_loader``
   * - DR-21 Two live pages in one page-table entry
     - With a 1 MB window the acknowledgement point sits 100 bytes into
       stream page k. A segment carries the scan point into page k + 256,
       which maps to the same page-table entry as page k. The entry is
       overwritten and page k is orphaned, so a retransmission near the
       acknowledgement point is compared with the wrong page and dropped on
       every retry, and the freed page is still in use.
     - high
     - The retained span is bounded in pages touched (RETAIN_WINDOW, at most
       255 pages), so two live pages never share an entry (Hiddenite-DPI
       Architecture, section 7.1).
     - ``top_ret_window`` (the acknowledgement point inside a page, the
       span filled to its last page across the 2^32 wrap, then a fifth page
       refused and resends at the acknowledgement point compared) and
       ``top_ret_slide`` (a read-back frame past the window moves the point
       up one page), both at a RETAIN_WINDOW of 4 pages. The entry reuse at
       256 pages is not simulated, because a full window takes about 1 MB
       through one lane.
   * - DR-22 Lost acknowledgement and a dropped retransmission
     - A client's last segment is acknowledged, the acknowledgement passes
       the block and the page is freed, and the acknowledgement is then lost
       downstream. The client's timeout retransmission lies wholly below the
       acknowledgement point and is dropped, so the server never sends a
       duplicate acknowledgement and the connection hangs.
     - high
     - Such a segment is forwarded with its payload removed and its lengths
       and checksums rewritten, so it draws the acknowledgement without
       letting an unscanned byte through. A keep-alive probe is handled the
       same way.
     - ``top_ret_legit`` (timeout resends below the acknowledgement point
       in IPv4 and IPv6, a spurious resend across it, keep-alive probes with
       and without a byte, each stripped frame checked by Scapy from a
       capture of the run), ``top_ret_forged`` (changed resends after forged
       acknowledgements) and ``top_retransmit``.
   * - DR-23 Retained store exhausted by unacknowledged directions
     - Many connections whose receivers never acknowledge hold one page each.
       The store stays at its watermark, and a most-pages victim rule evicts
       benign bulk flows, whose next retransmission after a downstream loss
       is then lost for good. Line rate with an acknowledgement delay of
       80 ms alone fills 1 GB.
     - high
     - The store is sized as line rate times 320 ms (4 GB by default). Bytes
       unacknowledged past RETAIN_AGE are released through the timer wheel
       with one event per direction, and a segment that finds no page is
       dropped and counted instead of evicting another flow.
     - ``top_ret_stale`` (246 never-acknowledged spans and four benign bulk
       flows in a store of 256 pages, seven more spans refused for want of a
       page, one release record per stale span after RETAIN_AGE and none for
       a benign one). Registered as a known issue, because the test waits
       only for ingress before its late phase, so the store decides its late
       appends before benign acknowledgements free pages, in an order that
       the model does not follow (Hiddenite-DPI Known Issues, section 4).
   * - DR-24 Page-table reads outrun the HBM read budget
     - With only the retainer number in the state line, every retained write
       first reads its page-table line. At 64 B frames that adds 148.8M reads
       per second to 324M beats of context reads, above the 425M beats the
       port carries, and use case 1 stalls.
     - high
     - The state line holds each direction's current page, so an append reads
       nothing and only a page crossing writes an entry. No ordinary packet
       makes an extra read.
     - ``top_line_rate`` fails its TCP phase of 64 B frames with payload on
       any HBM read other than a context read, so an append that read a
       page table would fail it. ``top_ret_flood`` adds a flood of compared
       64 B retransmissions to use case 1 and fails when context reads lag
       the arrivals.
   * - DR-25 Load-number rewrite overwrites a newer write-back
     - After a reload the wheel reads flow X's record under the old number.
       Before the read returns, a segment carrying the first half of a
       pattern is scanned from the root and written back under the new
       number. The wheel then writes the root state over it, and the second
       half of the pattern is missed.
     - high
     - The wheel's rewrite of a stale load number is a control task through
       the context manager, ordered with write-backs like an expiry
       (Hiddenite-DPI Architecture, section 10).
     - ``top_reload_race`` (a segment in every eighth cycle after the
       visit's read), ``top_reload_wrap`` (257 loads beside an idle flow)
   * - DR-26 Wheel entries placed a whole timeout ahead
     - With TIMEOUT_EST at 300 s, a connection closed after one second keeps
       its wheel entry for 300 s, because write-backs don't touch the wheel.
       At 125K closes per second, or 37M per second for a flood of
       four-packet connections, the spare entries run out, later inserts
       find no block, and their flows never expire. The same placement keeps
       a direction's retained pages until the 300 s visit instead of
       RETAIN_AGE, and a flow moved while its tick is backlogged fires a
       whole rotation late.
     - high
     - An entry is placed at its timeout, no earlier than the next tick and
       no further than WHEEL_HORIZON ahead, and a visit to a flow not yet due
       re-arms it the same way. Stale entries last at most one horizon. The
       timer region has blocks for two entries per slot, and an entry that
       finds no block raises an error event and is counted.
     - ``age_close_burst`` (3,000 closes, stale entries gone one horizon
       after the last close, no entry lost), ``age_tick_burst`` (1,500
       entries due in one tick, none lost), ``age_visit_burst`` (no flow
       read at another state's timeout) and ``top_ret_horizon`` (RETAIN_AGE
       releases a span on time beside a far longer TIMEOUT_EST). A moved flow
       behind a crowded tick expired up to five ticks late in
       ``age_tick_burst``, which the test does not fail (known issues).
   * - DR-27 Parked contexts flushed by a SYN flood
     - An insert that can't be queued parks a client's context in its
       half-open set. The flood writes each set about every 68 us and
       replaces the oldest way, so the parked way is gone in about 270 us
       and the connection runs untracked. A parked flow that held segments
       can't be evicted either, because eviction tasks name a slot.
     - high
     - A full set replaces only ways in a handshake state, and a set of four
       parked ways refuses the new context. The flow table retries parked
       inserts itself, and a retry that finds no place ends the flow with a
       table-full event. A parked context holds no segments, and its held
       frames are released with one event at the refusal.
     - ``ftab_park``, ``ftab_retry`` and ``bind_park`` at unit level, and
       ``top_syn_park`` (refused inserts forced during a SYN flood, each
       parked connection ends tracked and scanned, connections that held
       segments among them). A refused flow's held frames are released in
       order in a job of its cell (``engine_release_job``).
   * - DR-28 SYN flood with payload
     - With SYN data forwarded, 120 Mpps of SYNs with one byte of payload
       each take a retainer and a page per half-open flow, and every replaced
       way then needs a release with one event, 120M events per second
       against a 6.8 GB/s host port. The ring backs up, cells stop draining
       and ingress stalls.
     - serious
     - A context in a handshake state neither holds nor retains. A SYN or
       SYN-ACK payload is not scanned and does not move the scan point, and
       the frame is forwarded with its payload removed or dropped by
       POLICY.SYN_DATA_VERDICT. A SYN-ACK that acknowledges more than the
       initiator's ISN plus one is dropped with an alert.
     - ``engine_syn_data``, ``engine_synack_ack`` and ``engine_early_drop``
       at unit level, ``top_syn_payload`` (a SYN flood with one-byte payloads,
       no retained page, no per-SYN event, no stall), ``top_fast_open`` (a
       Fast Open client whose payload is removed from the SYN and scanned
       when sent again) and ``top_synack_ack``.
   * - DR-29 The wheel link of every insert is still a write
     - With a new UDP flow in every 64 B packet, each insert writes its key
       and state lines, and linking its wheel entry writes a timer block
       beat. Three beats per packet are 446M per second against the 425M
       that the write port carries, so inserts back up and are refused.
     - critical
     - The flow table writes the wheel stamp with the key line, and
       ``hd_age`` gathers each tick's entries in an on-chip tail block
       (256 KB planned for 4,096 ticks, 192 KB built), writes a block only
       when it is full and hands a fired tick's tail entries to its visits
       on chip, about 2.1 beats per packet in all.
     - ``top_new_flows`` fails on any refused insert or ingress stall and
       prints the HBM write beats per new flow. With the stamp written with
       the key line and the tail blocks built, it passes with no refused
       insert and no stall cycle at 2.14 beats per new flow.
   * - DR-30 Half-open and holder entries too small
     - A parked context needs its 41 B key, the whole 64 B state line and its
       creation time, about 904 bits, against the 768 first planned. A holder
       entry needs about 110 bits for each of its eight runs plus the slot,
       flow ID, chunk count and class links, about 976 bits.
     - critical
     - Both entries are 1,024 bits. The half-open table is 4 MB and the
       holder table 2 MB, and the on-chip budget is raised to match.
     - The half-open entry is a whole record of 1,024 bits in macros. The
       segment store's holder and chunk state are not yet narrowed. The
       unit runs of ``make synth TOP=hd_top`` put 89.8 Mbit in 11,022 RAM
       macros in ``hd_seg`` against its 6 MB, and the run did not reach the
       flow table, so the SRAM of the whole block is not yet known (known
       issues).
