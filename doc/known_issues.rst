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
Two top-level tests fail and are registered as known issues (section
4). Work may land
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
   * - Segment store on-chip budget
     - At full size ``hd_seg`` keeps 1,146 bits per holder entry and 168 bits
       per chunk, 7.55 MB on chip, against the 1,024 and 128 bits (2 MB and
       4 MB) of the budget. The eight runs of an entry take 1,088 bits in
       fields that carry the sequence space, placement at either end of a
       run and a chunk count that can reach the region's size. A chunk keeps
       a successor link in its record or in the next-frame RAM, and the frame
       length, which can't be derived because padding and other bytes after
       the IP payload are carried to egress. A successor kept in the chunk
       link of a frame's last chunk would make S4 wait for the copy, which
       takes that chunk after S4, or make the run walk follow chunk chains
       (Hiddenite-DPI Architecture, section 7.2).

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
       released only at the next visit.
   * - Expiry after a visit at a short tick
     - With TICK_NS at 100 ns, 160 single-frame UDP flows and every HBM
       answer after 300 ns, probe runs of ``top_clear_visit`` that clear the
       table 3,000 cycles after the first expiry record (at its first point,
       and at its third after the change of TICK_NS) gave up to 34 flows
       their expiry records 0.6 to 2.8 us after the test's window of one
       tick and 3 us, and one record came 6.1 us after its due time although
       the wheel's visit of its entry came on time. The delay falls between
       the visit and the expiry task. The Hiddenite-DPI Interface, section
       7.2, allows the time to read the tick's list and run the task but
       gives no figure for it, so the runs do not show whether the block
       breaks a rule. The test clears the table earlier, and the probes are
       not in the tree.
   * - Timer blocks visited without a read
     - In the same probe runs the entries of two timer blocks that were
       written 100 to 350 ns before their tick fired were visited with no
       read of either block on the HBM port. Whether the entries were taken
       from the on-chip tail block or the blocks are read later was not
       found, because the clear ended the run.
   * - Eviction task of a torn-down victim
     - In ``top_reasm_evict``, run in the event-driven simulator with a
       monitor on the eviction control and the engine lanes, the first
       victim's held segments were released by its RST 45 ns after the
       victim was taken. Its task by slot was accepted by the flow table at
       57.27 us and reached its engine only at 96.73 us, and its eviction
       tag stayed in use meanwhile. Where the task waited is not yet found.
   * - Dropped lookup on a DRAINING cell at the top level
     - A write-back result that meets a cell with no references while a
       lookup in flight has matched it is held until that lookup commits,
       and if the page limit drops the lookup the held result removes the
       cell or starts its next write-back (Hiddenite-DPI Architecture,
       section 4.2, R1). ``cmgr_drain_drop`` and the ``drain`` proof cover
       the case in the unit, and ``top_drain`` runs it through the ports.
       The ports show only that a trial's timing brackets the case: the
       last frame dropped at the share while the insert's key-line write
       falls 18 to 21 cycles after the frame's final beat. That window was
       set from a run in the event-driven simulator with a monitor bound
       into ``hd_cmgr`` through the signal names of the unit test, which
       counted one trial of 32 that reached the case (a done on the cell
       with no references and a lookup pinned, then that lookup dropped),
       at 19 cycles, and one more whose done met the pinned cell. The
       monitor is
       not part of the test, because the prebuilt block in Verilator hides
       the unit. A change of the block's latencies by a few cycles can move
       the case out of the sweep while trials still fall in the window.
   * - Load number of half-open contexts
     - Half-open entries keep the load number, and for three passes after a
       load the half-open sweep brings every entry of an older number to the
       current one with both automata at the root. A set that an operation
       meets while the sweep reads it is skipped in that pass, so a set met
       in all three keeps its older number. The wheel's sweep sets the load
       floor after 4,097 ticks without waiting for these passes. A pass takes
       8K cycles in which the table's port is idle, which the port's budget
       of 63% leaves well inside 4,097 ticks, but no logic enforces it.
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
   * - Holder entry during a comparison
     - The holder entry is not locked while an in-order segment is compared
       with held frames. This is correct only because an engine sends one
       request per flow at a time, and only an eviction mark can reach the
       entry meanwhile.
   * - Held frame time stamps
     - A held frame keeps the low 40 bits of its arrival time for its
       read-back descriptor, so a frame held longer than 2^40 ns (about 18
       minutes) comes back with a time off by a multiple of 2^40 ns. Which of
       two held frames arrived first is taken from their arrival ranks in the
       run and does not depend on the time.
   * - Held-frame comparison depth
     - A read-back job keeps back at most two frames of a run, and a held
       frame is compared only with the kept frames among them. A frame that
       overlaps a kept frame with two or more frames of the run between them,
       such as the third of three small frames nested in a large one, is not
       compared with it, and the bytes it shares only with that frame are not
       checked. A job whose frames overlap runs three frames ahead of its
       lane, where the architecture names two, and at most 11 jobs do at
       once, so that the read-back still fits beside the 1,130 pages kept for
       ingress (Hiddenite-DPI Architecture, section 7.2); the twelfth waits.
   * - Read-back and ingress
     - Read-back beats are written into the frame store only in cycles in
       which the parser offers no beat, and a reserved frame can also wait
       for pages that ingress takes, so while ingress offers a beat every
       cycle the read-back waits.
   * - Segment store limits
     - The 1 MB limit counts each run's span plus the new segment's length, so
       overlapping copies count more than once. A segment that touches more
       than two runs, or overlaps a run of more than 64 frames, is refused as
       unchecked, even where its overlap spans 64 frames or fewer. A segment
       that starts inside a run of three frames or more waits for a walk of
       the run, at least 2n + 8 cycles for n frames read, and a fifth such
       hold while four wait is refused for the share. A held frame is compared
       at read-back only with its neighbors in the run, so its bytes over a
       later frame that is not its neighbor are not compared. A skipped range
       over 16 MB is reported with a saturated length in the event.
   * - Segment store read-back rate
     - One walker serves the 12 read-back slots at two cycles per chunk and
       one frame at a time, and the writer into the frame store takes one
       frame at a time. No rate was measured. The copy reads a frame's next
       page only after the response to the page's first beat.

4 Failing tests
===============

The tests below are registered with a known-issue reason (``_KNOWN`` in
``dv/top/tests.mk``), so they are run and reported but do not fail
``make test``. Every other test must pass. No formal job has a known issue.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``top_reasm_attack``
     - Use case 3 at its scope: 10,000 preloaded holding flows, 40% of the
       offered load attack traffic and a segment region made small
       (event-driven simulator, seed 82). In a run of 1,237 errors on the
       tree before the mend of the conflict alert's length, every one of the
       block's 1,098 eviction records had reason 2, against 1,054 in the
       model, and LOOKUPS was higher by the same 44. The 44 records that fit
       no state of the model are of holders of 1 or 2 chunks on attack
       flows, whose frames the model takes as refused because the flow's
       record shows no holder at its end. 984 victim checks fail, 789 of
       them naming one rival flow that the block evicted with 5 chunks at
       187,462 ns while the model placed that eviction before a frame of the
       flow that arrived 278 ns earlier. 54 frames that the model takes as
       refused at their hold leave the block, and HELD_DROPS was 1,508
       against 1,550. These point to where the model places an eviction
       against a frame that arrives close to it, and the victim check
       assumes a window of 5 us and chunk counts taken at ingress, which the
       Hiddenite-DPI Architecture, section 7.2, does not give, but neither
       was decided. The 24 conflict alerts of the compared length in that
       run are mended in this tree. The last CI run, on this tree, gave
       1,148 errors, whose kinds were not read.
   * - ``top_clear_visit``
     - Every record and window check passes at all five points, but the
       test also requires at least one point's clear write to meet a
       block-read response beat, and it aims the clear from the ports, at
       the request of the wheel's next block read plus the shortest read
       latency seen. With the request and response slices of ``hd_mem`` the
       aim is off by up to 6 cycles. Built without coverage counters, the
       nearest beats came 2, 1, -1, 2 and 4 cycles from aims of 0, -1, 1, 0
       and 0, and the test fails. In the coverage build of the last CI run,
       whose random start values differ, two points met a beat and the test
       passed. The aim was not taken again for the new latency.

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
   * - Timing of the whole-record half-open table
     - Missed before repair. ``make synth TOP=hd_ftab`` (966,134 cells)
       misses by 466.7 ps before repair and meets the clock with 73 ps to
       spare in synthesis's estimate. The delivery now reads its per-lookup
       state through decoded copies of the lookup tokens, which took its
       worst path from 1,163.1 ps to 87.8 ps in the module alone. The worst
       path of the unit runs from the own-key valid bits into
       ``u_op.next_hits`` (61 ps in the module alone), and the next are the
       read enables of the half-open table's register files from
       ``stage0_op`` of ``hd_ftab_half`` (420.5 ps). Every operation reads all
       four ways and synthesis joins equal registers, so the read enables need
       a registered row select inside the RAM wrapper.
   * - Timing of the full design
     - Missed by 825.5 ps. ``make synth`` times the block over the units'
       netlists after the layout tool has buffered each of them as its first
       repair would (README, section 5), and fails. Every unit and the top's
       own part meet the clock by synthesis's estimate, and the block holds
       exactly the cells and macros of its parts (6,347,477 cells, 31,825
       RAM macros of 260.2 Mbit). The request and response slices on the
       client ports of ``hd_mem`` and the registered turn of
       ``hd_ret_mem``'s shared port took the block from -2,209.2 ps to
       -825.5 ps. The misses left are combinational chains through several
       units: a reader of ``hd_ret`` through ``hd_ret_mem``'s request select
       into the address compare of ``hd_mem``'s slices (-671.2 ps from a
       register, -825.5 ps from ``rst_n``); ``rst_n`` into ``hd_host``'s
       event stage (-559.1 ps), through ``hd_egress``, ``hd_pbuf`` and
       ``hd_seg`` back into ``hd_pbuf`` (-427.4 ps), into ``hd_seg``'s copy
       stage (-263.1 ps) and ``hd_age``'s event record (-173.6 ps); and
       ``hd_seg``'s eviction task into ``hd_ftab``'s task request
       (-352.8 ps). The block's slack rests on buffering without placement
       or timing repair and wires estimated from fan-out, so a long wire
       across the block is not seen. 425 MHz at the ASAP7 slow corner is not
       shown.
   * - Block netlist simulation
     - Not a check of ``make pnr``. ``make pnr-block`` runs
       ``top_reset_access`` on the block's synthesized netlist from x, and
       one run passed with every valid, ready and interrupt output known at
       each of 4,058 clock edges out of reset. In a memory slot of the shared
       machine the run was stopped by the kernel at 12.2 GB, 8.6 minutes in,
       above the 10 GB that a check may take, so the requirement that the
       synthesized netlist passes a top-level test in the release flow is met
       only by that one run, outside the flow.
   * - Timing of the units
     - Every port is driven by a BUFx4 and loaded with a BUFx4 input
       (syn/hd.sdc). Every unit meets the clock by synthesis's own estimate
       in the last full run of ``make synth`` (README, section 5), and four
       miss before repair: ``hd_engine`` (-412.8 ps), ``hd_seg``
       (-528.7 ps), ``hd_ftab`` (-466.7 ps) and ``hd_mem`` (-5.5 ps). After
       the mends of the alert length, ``make synth TOP=hd_engine`` gave
       -418.4 ps before repair and 56 ps in the estimate, and ``make synth
       TOP=hd_seg`` -381.1 ps and 53 ps, whose worst path is an AND3x2 of the
       chunk allocator's cache bits that drives 2,057 loads. ``hd_host_evt``
       at the block's 24 event sources misses by 210.6 ps before repair.
       Slack before repair moves with unrelated changes in a unit, so every
       figure holds only for the tree it was taken from.
   * - Use cases 2 to 6
     - Use case 2 runs as ``top_reasm_cut``, which passes with no refused
       insert. Use case 3 runs at its scope as ``top_reasm_attack``, which
       fails (section 4). Use case 4 runs as ``top_syn_flood`` with
       100,000 established flows and passes. Use case 5 runs as
       ``top_accounting`` and use case 6 as ``top_malformed_policy``, both
       passing.
   * - CI time
     - Missed. The last run of ``.ci/run`` on a fresh clone with 8 cores and an
       empty HOME passed in 36.2 minutes and 262.5 processor minutes against
       the aim of 30 minutes. The run before it took 55.6 minutes and 382.3
       processor minutes. The block's part and the suite binary with the
       coverage counters took 950.6 s of wall time and 3,130.1 processor
       seconds, and the runs 11,553.3 processor seconds, the longest
       ``top_reload_wrap`` (606.7 s) and ``top_rejoin_span`` (590.0 s). The
       cycle-based simulator now runs a model of the rows of each RAM array
       in place of its macro tiles, which took those two runs from about
       1,000 to about 510 processor seconds with counters in a measurement on
       the shared machine. The part's library and the suite are compiled
       side by side, and the unchanged runs of the mutants take their
       outcome from the same tests in ``make test``. No run pinned to two
       cores was made. Half the processor time, about 131 minutes, estimates
       such a run, above the aim of 100 minutes and the 120 minutes at which
       CI stops a run. Most of the time is the runs of the block.
   * - Coverage
     - Met for lines and branches at the top level. ``make coverage`` in the
       last CI run gave 97.1% of the lines and 96.3% of the branches of
       ``rtl/`` over the 65 top-level runs of the cycle-based simulator, with
       ``common`` lowest (74.6% and 80.4%) and ``host`` next (91.2% and
       90.7%). The checkers and the RAM macro models are excluded, each with
       its reason, and the row model of the RAM arrays that the cycle-based
       simulator runs in place of the macro tiles is built without counters,
       so the tiles' lines are not counted. The unit tests and the six tests with the fingerprint
       preload run in the event-driven simulator and give no coverage. Of
       the test plan's cover points, only the 14 that the block's ports show
       are written as cover properties, and ``table_full`` and
       ``loader_error`` were not hit. The other points need cover properties
       bound inside the prebuilt part, which is not built.
   * - Formal proofs
     - ``make formal`` proves the chunk allocator, the binder's completion
       order and its single write of each write-back command, and the
       ownership and per-flow order of ``hd_cmgr`` at two engines of two
       cells and four flows, and that a read of the memory master's write
       queue returns the latest write, at six entries, by k-induction
       (Hiddenite-DPI Verification plan, section 8). The page accounting of ``hd_cmgr`` is not proved,
       because its frame page RAM answers with free data in the proof, and
       no bound in cycles is proved for a held write-back result. The read
       tags of ``hd_mem`` are not proved, because its sizes are package
       constants with no parameter. The Murphi models of ``make model`` check the
       protocol but are no substitute. The simulation checkers of the proofs
       run in ``seg_chunks`` and the ``bind_*`` and ``cmgr_*`` tests, in the
       simulator only, and the ownership checker of ``hd_cmgr`` and the
       freshness checker of ``hd_mem`` are also bound into the top-level
       builds. The freshness checker forgets its line images at every reset,
       because the shared simulations load a new memory image while the
       block is in reset, so a read is checked only against the writes since
       the last reset.
   * - Mutants
     - Two waived rows, M01 and M16, keep their reasons after their proofs of
       equivalence gave no answer in 900 s. The other 40 rows of the table are
       killed by ``make mutants`` (Hiddenite-DPI Verification plan, section 7).
       M17 left the table, because its line in ``hd_cmgr_dir.sv`` changed with
       the held write-back result, and M15 and M30, because their lines in
       ``hd_host_ring.sv`` changed when the ring began to count records into
       the interrupt at the producer write's response.
   * - Place and route
     - Missed. ``make pnr`` lays out every unit, whole, at a reduced size or
       module by module (README, section 5.1), and fails. Nineteen designs
       pass every check: ``hd_parse`` and ``hd_egress`` whole at full size,
       ``hd_cmgr`` whole at 20 engines of two cells, ``hd_ret_mem`` whole,
       six modules of ``hd_ftab``, four of ``hd_seg`` and five of
       ``hd_host``. These have no passing layout: ``hd_bind`` (setup -7.3 ps
       at the slow corner at 5 endpoints on its die of 500 um, every other
       check passed); ``hd_pbuf`` (setup -1,492 ps on its first die, from
       unregistered descriptor read data to the engines, and unrouted nets
       after detailed routing on its die of 800 um); ``hd_mem`` (5,567
       router violations beside its register files, and extraction failed
       on the run at 30% utilization); ``hd_engine`` (global routing
       congested, setup -17,858.8 ps from the staged automaton load, and
       -2,042 ps on the scan loop in an earlier run); ``hd_ret`` (hold -628 ps after 195,677
       buffers, setup -501 ps, routing overflow); ``hd_age`` (unrouted nets
       after detailed routing since the tail RAM was split by word);
       ``hd_host_evt`` (hold -25.6 ps at 29 endpoints); ``hd_ftab_fp`` and
       ``hd_ftab_half`` (6,197 router violations at best), ``hd_ftab_dlv``
       (global routing congested) and ``hd_ftab_op`` (not laid out);
       ``hd_seg_hold`` (3,755 violations when stopped), ``hd_seg_readback``
       (436 router violations), ``hd_seg_buckets``, ``hd_seg_chunks`` and
       ``hd_seg_records`` (501 to 12,190 violations). Modules with many 128
       by 64 register files fail detailed routing on M4 at the macro edges.
       The own logic of ``hd_ftab`` and ``hd_seg`` outside their modules and
       the top's own logic are in no layout, and the reduced layouts of
       ``hd_cmgr``, ``hd_ftab`` and ``hd_seg`` leave the fan-outs and read
       selects of their full-size tables to synthesis's estimate. The passing
       layout of ``hd_ret_mem`` and the runs of ``hd_mem`` were taken before
       their request slices and the shared port's turn, and no layout was
       run on them since.
   * - Port timing against the clock tree
     - The constraints time every port against the clock at its source,
       with a minimum input delay of 30 ps, while a layout's registers see
       the clock after its tree: 480 to 840 ps on dies of about 500 um. Every
       input then needs hold buffers (45,000 in the reduced ``hd_cmgr``,
       78,000 in ``hd_mem``, 195,677 in ``hd_ret``, which still missed), and
       every output loses that much setup. Units with unregistered ports
       (``hd_pbuf``'s descriptor and frame reads, ``hd_bind``'s snapshot
       responses and ``cpl`` handshakes) suffer most.
   * - Unreset qualifier in the chunk allocator
     - ``candidate_stale`` of ``hd_seg_chunks`` is control state without a
       reset. It only qualifies ``candidate_valid``, which is reset, and is
       computed again every cycle, so no test shows it, but it breaks the
       rule that control state is reset.
   * - Constant registers of the segment store
     - ``make synth TOP=hd_seg`` finds 469 register bits constant from reset
       on (``region_chunks[0]`` among them) and removes them, and one of them
       has no reset, so synthesis takes it to power up at its constant
       value. Which register that is was not read, so whether the RTL relies
       on an initial value there is not known.
   * - Netlist runs
     - The netlist runs cover 8 of the 33 engine tests and 3 of the 8
       ``pbuf`` tests, because each takes minutes on the netlist, and they
       leave out the testbench checks that read signals inside the design.
       The binder tests' formal checkers find no target in the netlist.

6 Limitations
=============

The behaviours below are known from the RTL and differ from what a user could
expect, or from the specification as it stands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limitation
     - Reason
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
       write responses, so a failed timer write is reported only as an HBM
       write error (an error record of reason 2, ERR_STATUS bit 1 and the
       interrupt).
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
       the head of the queue waits for a mover, or the queue for one of the
       four places aside for operations on locked buckets, the port waits up
       to 1,023 cycles before it refuses. Refused inserts raise no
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
   * - Parked contexts
     - A retry is sent one in 16 cycles at most and only after 1,024 cycles
       without a refused insert, so under a sustained refusal rate parked
       contexts wait, and a parked context is never aged. A context refused
       by a set of four parked ways is lost: the flow is untracked from its
       next frame, and its retained span is not released. A
       retry that finds the flow neither parked nor in HBM (it ended between
       the take and the lookup) loads a fresh context, which is written back
       to the half-open table in state NEW and aged out there.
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
     - Data from a direction whose handshake was not seen is forwarded
       unscanned. The in-order bytes of a segment after which the flow is still
       in a handshake state are scanned without a retained copy, so a resend of
       them is stripped. A SYN-ACK is checked against the initiator's ISN plus
       one only in SYN_SENT and SYN_RCVD, and a repeated SYN-ACK in a later
       state has its payload removed like any SYN. The window of a SYN is not
       kept for the responder's direction, so with WINDOW_CHECK set the
       responder's data ahead of the initiator's first acknowledgement is
       dropped as out of window. This was seen while writing
       ``engine_early_drop`` and is not changed, because the state line that
       the reference model expects has no window there. The window check of a
       direction starts only once the other direction's ISN is known. With
       WINDOW_CHECK set, an RST outside the window is dropped and counted as
       out of window, like any segment. A SYN-ACK that the initiator sends in
       SYN_RCVD is checked against the initiator's ISN plus one like the
       responder's. Stream offsets wrap after 2^44 bytes of a direction.
   * - Own-key read error
     - An insert whose own-key read fails twice, or once when it has no free
       candidate, ends as if the table were full, even when the slot it could
       not read holds another flow with the same fingerprint
       (``ftab_ownfail``).
   * - Lookup on offer at a table clear
     - A task's control lookup already offered to the context manager when a
       table clear starts stays on offer and runs when it is taken. The lookups
       queued behind it are refused only after that.
   * - Unreadable key line
     - A record whose key line keeps failing (poisoned) is never identified. It
       stays in the table, and every lookup that reads it is untracked,
       including a lookup of another flow with the same fingerprint. Each such
       lookup reads twice and raises two error records.
   * - Untracked context without its state line
     - A context untracked by a read error whose state line could not be read
       starts from a fresh record, so the old record's held segments and
       retained span are not released. A lookup of such a record reads the
       poisoned state line twice, in its first read and alone after the second
       pass found the key line, and raises two error records.
   * - Second read pass
     - The second read pass of a failed lookup waits for a cycle in which no
       new group is queued, so a join in every cycle could delay it without
       bound. Line rate gives about one frame in 2.9 cycles.
   * - Repeated table-full events
     - Each write-back of a UDP context with no slot tries its insert again,
       and each try that finds no place raises a table-full event. This is
       not specified and not checked.
   * - Default alert rate
     - The reset value of ALERT_RATE (0xFFFF) gives a token every 15.3 ns,
       about one in 6.5 cycles, while the event ring writer needs 11 cycles or
       more for each record, so a flood of alerts at the default rate still
       holds its sources and can stall ingress (Interface specification,
       section 5.3).
   * - Alerts behind other records
     - An alert behind a record of another kind from the same source waits for
       the host port, because each source is delivered in order.
   * - Read errors of a compared frame
     - A read error while a held frame is only compared, not delivered, raises
       no record then. The frame is read again at delivery, where a line still
       poisoned gives the record. No test covers it.
   * - Engine record write path
     - ``hd_engine_records`` takes ``dlv_in`` combinationally into the record
       RAM's write port, so its timing swings with unrelated changes (see the
       timing row of section 5).
   * - Long files
     - ``hd_ftab_op.sv`` holds about 880 lines of logic, ``hd_ftab_slow.sv``
       about 690, ``hd_ftab_dlv.sv`` about 650 and ``hd_engine_lane.sv`` over
       1,000, past the split of about 600 lines of logic that the house style
       sets.
   * - Retained store corner cases
     - In ``hd_ret`` a page-table line lost to an HBM read error during a
       free walk leaks its pages until the next table clear. A give-back
       that loses the line of the old scan page's entry frees the whole span
       instead, and its direction's later retransmissions are stripped. A table clear
       must come with no request in progress; the checker asserts it but
       can't see a job already inside the writer.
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
     - The 39 top-level tests without the fingerprint preload run in
       Verilator in ``make test``, each a run of one suite binary built with
       the block, and pass there except the three with a known issue
       (section 4), which fail there with the same faults (Hiddenite-DPI
       Verification, section 3.4). The six tests with the preload run only in
       the event-driven simulator, because the prebuilt block hides the RAM
       models that the preload writes. A preload that reaches the prebuilt
       block is not built. Line and branch coverage is counted in these
       runs only (Hiddenite-DPI Verification, section 4).
   * - Refused inserts in the model
     - The model can't predict which insert is refused, so it takes each
       refusal from the block's output: it tries the points where a
       differing flow could have been refused and keeps the one that
       explains its output furthest, then compares REFUSED_INSERTS and
       TABLE_FULL exactly (Hiddenite-DPI Verification plan, section 2.4). A
       parked TCP context that held nothing and dropped nothing before its
       retry leaves no trace but the count, so such a refusal fails a test,
       except in ``top_syn_park``, which bounds REFUSED_INSERTS instead. The
       model expects PARK_REFUSED and WHEEL_NO_BLOCK to be 0, and takes a
       TCP flow without a place as one never refused.
   * - Write-queue proof
     - The proof that a read returns the latest write covers ``hd_mem_wq``
       alone, at 6 entries and one read slot, with the read compare and the
       read path played by its harness (Hiddenite-DPI Verification plan,
       section 8.6). Write errors, the poisoned table and the W channel data
       between the queue and HBM are outside it, and a read that meets a later
       write of its byte is not checked. The fault in which writes do not
       wait for reads at HBM passes the proof.
   * - Retained copy in other tests
     - The model creates the retained copy only in the retained-copy tests,
       ``top_reasm_attack`` and ``top_reasm_evict``, so another test never
       expects a stripped resend or an acknowledgement dropped for running
       ahead of the scan point. The acknowledgement distance in the state lines is masked in
       the comparison.
   * - Eviction at the top level
     - ``top_reasm_attack`` and ``top_reasm_evict`` set SEGMENT_CHUNKS and
       SEGMENT_WATERMARK small, so evictions at the watermark, a teardown
       that meets one and a relocation beside one run at the top level, and
       ``top_holder_full`` offers 200 more holders than the holder table's
       16,384 entries. ``top_holder_full`` and ``top_reasm_evict`` pass.
       ``top_reasm_attack`` fails (section 4), so its cases are run but not
       yet checked at the top level. The segment store's other limits are
       checked only by the unit tests of ``hd_seg``.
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
   * - Unused eviction ranges in the scoreboard
     - The scoreboard drops the invalid ranges of an eviction record before it
       compares, so only ``top_seg_ranges`` checks that unused ranges are zero.
   * - Stale read after a failed masked write
     - The timer region is written in whole lines, so
       ``top_timer_write_error`` has no masked write to fail. It reads back
       a block whose whole-line write failed, and the four failed reads end
       the block's walk with an error record of reason 6 and a count of 7.
       A read after a failed masked write is covered by the unit test
       ``mem_poison_lanes`` only. ``top_seg_error`` did not reach a page
       freed while not owned, which the unit test ``seg_pbuf_free`` covers.
   * - Lateness in age_timer_error
     - In ``age_timer_error`` the flows of the other timer blocks expired up to
       18.7 us (about nine ticks) after their due time, against the 7 us of the
       accounting target, so its lateness check is off. The cause was not
       looked for.
   * - Clear while DRAINED is read first
     - The case in which software reads DRAINED before the wheel sends a task
       and then starts a table clear is covered by ``ftab_clearpaused`` in the
       unit testbench only.
   * - Full-size tests
     - ``top_line_rate`` and ``top_syn_flood`` reach into the fingerprint RAM
       models for the preload, so they can't use a prebuilt block.
