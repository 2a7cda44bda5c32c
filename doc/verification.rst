.. =============================================================================
.. verification.rst: top-level test plan, models and status
.. =============================================================================

============================
Hiddenite-DPI Verification
============================

1 Strategy
==========

The block is verified at the top level against one transaction-level
reference model, written from the Hiddenite-DPI Interface specification
without reading the RTL. A test drives frames and register accesses into
``hd_top`` through the testbench harness, runs the model over the frames the
block accepted, with their arrival times, and compares every observable
result with the model's:

* egress frames per flow, in the order the model completes them within the
  flow (arrival order, except that held frames leave when they are read
  back), unchanged, with timestamp and mirror flag, and exactly the frames
  the model sends,
* hit blocks in the hit ring and records in the event ring, found by walking
  each ring from the consumer offset to the producer offset that the block
  wrote, with CONS advanced by register write,
* the counters of section 8.2 of the specification,
* the flow records left in HBM, read through the memory model's back door.

Cross-flow order is free in the specification, so nothing is compared across
flows. Values that depend on residency or timing (the cell, half-open and
memory counters, the slot in hit and event headers, the event time, the
reread flag of the state line) are checked by relation or not at all, as
section 3 states.

A test waits for the block to settle before it checks: quiet ports,
STATUS.DRAINED and no frame-store page in use, then quiet ports again, because
an engine can scan a 9,000 B frame for thousands of cycles without a port
transfer. The quiet period is 1,000 cycles, several times the longest answer
of the memory models, and longer in the tests that slow the memory or send
9,000 B frames. Every wait has a limit, so a block that stops taking frames
fails the test with a reason.

Every test runs once in ``make test`` with assertions on, from random initial
state on a fixed seed, with the protocol checkers of the harness bound to
every port and the design's own bound checkers. It runs in the event-driven
simulator unless section 3.4 names Verilator for it. Each
test writes the table size to TABLE_BUCKETS before its table clear, 10 to 12
bits to keep the clear short, and the reference model takes the same size.
``top_line_rate`` and ``top_syn_flood`` clear the table at 10 bits and then
write their own size (22 and 18 bits), because their preload writes every
fingerprint row of that size (section 3.1). The simulator builds the block
for each test, in about 8 s.

Expected values never come from the design. The model itself is checked by
its self-test against values computed independently (section 2.3).

2 Models
========

2.1 Reference model
-------------------

The model (package ``hd_ref_pkg`` in ``dv/top/model``) consists of the parts
in the table below.

============================ ===============================================================
Part                         Content
============================ ===============================================================
Parser                       Ethernet, two tags, IPv4 with options, IPv6 with extension
                             headers, TCP and UDP; error classes in the precedence of
                             section 3.1; canonical key under FIELD_MASK; flow ID (zlib
                             crc32); Toeplitz hash; buckets and fingerprint for
                             TABLE_BUCKETS
Automaton builder            Aho-Corasick over byte classes from a pattern list; the
                             loader image of section 6.2; byte-by-byte scan with all
                             outputs of a state
Flow model                   contexts by canonical key; TCP handshake, sequencing rules
                             1 to 6 of section 3.5; SYN and SYN-ACK payloads removed or
                             dropped, SYN-ACKs past the initiator's ISN plus one dropped,
                             data above the scan point before ESTABLISHED dropped; UDP
                             streams; stream offsets with wrap count; verdict folding;
                             untracked frames; teardown by FIN and RST
Segment store                runs of held frames per flow (Hiddenite-DPI Architecture,
                             sections 7 and 7.2); the outcomes HELD, HOLES, BYTES and
                             UNCHECKED; comparison of an in-order segment with every held
                             frame it overlaps; read-back in sequence order behind the
                             segment that reaches a run, each frame compared with every
                             kept frame below it and the later-arrived one of a
                             differing pair dropped; release of a holding flow at
                             teardown with one
                             eviction event; evictions and hold refusals that the block
                             decides (section 2.2)
Refused inserts              a refused TCP context parked until its retry, with its held
                             frames read back and sent first and its segments above the
                             scan point dropped meanwhile; a retry without a place; a refused UDP flow left without a record and
                             started again by its next frame (section 2.4)
Records                      key line of section 4.2, state line of the Hiddenite-DPI
                             Architecture, section 7.1, hit blocks of section 5.2, alert
                             and flow-end records of section 5.3
Aging                        expiry of a record at the first tick at or after its deadline
                             (section 7.2), the flow-end record and its time window, a new
                             flow under the same key after an expiry, and the records that a
                             completed load sweep renumbers (section 7.4)
Retained copy                acknowledgement point and span of each direction, the
                             acknowledgement check, the strip rows and byte comparison of
                             section 3.7, RETAIN_WINDOW by its page formula, the store's
                             free pages, release by RETAIN_AGE with its record, and the
                             payload removal of section 3.8; only in tests that create it
Counters                     every counter of section 8.2 that follows from the frames
Scoreboards                  egress per flow in completion order, hit blocks as multisets
                             per block, events as a multiset, counters, HBM records by
                             candidate slot
Frame builder and traffic    IPv4 and IPv6, tags, TCP options, checksums; TCP connections
                             with ISN control; random flow mixes and frame-size profiles
============================ ===============================================================

2.2 Model decisions
-------------------

The specification leaves the points below open. The model takes the reading
given, and a test that meets one of them says so in its failure report.

* A segment without payload is not sequenced: it neither counts as a
  retransmission nor moves the scan point, except for its SYN or FIN.
* A SYN or SYN-ACK with payload sets the direction's ISN, and its payload is
  neither scanned nor retained and does not move the scan point.
  SYN_DATA_VERDICT of drop drops the frame, which then changes no state, as
  any dropped segment. Forward sends it with its payload removed and mirror
  does the same with the mirror flag, and the frame then changes the context
  as a SYN without payload would. The payload bytes are not counted in the
  direction's bytes. Either way the frame raises one SYN-data alert and
  counts in SYN_DATA, and not in STRIPPED.
* A SYN-ACK whose acknowledgement is not the initiator's ISN plus one is
  dropped with an alert of reason 6 and counted in SYNACK_DROPS, without a
  change of state, while the flow is in a handshake state and the
  initiator's ISN is known, whether the acknowledgement lies above or below
  it. The tests send only acknowledgements above it. Every SYN-ACK of the handshake that
  acknowledges exactly ISN plus one sets the responder's ISN and scan point
  again. A SYN-ACK of an ESTABLISHED flow changes neither.
* A segment that would be held (data or a FIN above the scan point) is
  dropped and counted in EARLY_DATA_DROPS while the flow is in SYN_SENT or
  SYN_RCVD. In-order data in those states is scanned but not retained. The
  final ACK of the handshake counts as ESTABLISHED for its own payload.
* The packet count of a direction includes retransmissions, and a segment
  dropped by the window check changes nothing. The byte count of a flow-end
  record is the stream offset of the direction's scan point, less one after
  its FIN, so it leaves retransmitted bytes out.
* The window edge of a direction is the other direction's last
  acknowledgement plus its window, shifted by its scale when both SYNs carried
  the option and the segment is not a SYN.
* A frame of a flow after its teardown may meet the closed cell or no record,
  so its outcome is not checked.
* A TCP data offset below 5 and an IPv4 IHL below 5 take 20 bytes for the
  truncation check.
* The model does not follow the wheel's position. A frame before a flow's
  deadline keeps the flow, and a frame later than the deadline plus one tick
  and 3 us meets a new flow. A frame in between, or the end of a run there,
  is an open outcome, which the aging tests avoid and report as an error.
* A flow-end record is formed no earlier than the deadline (expiry) or the
  last frame (teardown), and no later than one tick and 3 us after it. The
  3 us cover the reads of the visit and the task and the write-back.
* Expiry and renumber tasks are directory lookups, and their number depends
  on timing, so with the wheel running LOOKUPS is checked against the frames
  as a lower bound.
* The wheel's visit of a record is recognised on the HBM port as a read of
  the record's address with read ID source 3, and the expiry or renumber
  task's read of the key line as the next read of it with source 1.
* A flow's frames are compared in completion order. A held frame completes
  when it is read back, and the frame that started the reads, or the
  teardown that released them, completes after the last of them with the
  flow's verdict after their scans. A frame still held at the end of a run
  must not leave.
* A segment that starts exactly at the start of a run's first frame joins
  the run as its first frame.
* Which insert is refused for a full insert queue depends on timing, so the
  model takes each refusal from the block's output, as section 2.4
  describes, and checks it against the rules there. The same holds for the
  moment at which the retry of a parked context inserts it.
* A refused flow's held frames are read back at the refusal, after their
  skipped ranges, scanned and sent in order with one eviction record of
  reason 3, so the parked context holds none. A flow's retries never count as a
  second refusal. The record that the retry writes has the parked bit (bit
  503 of the state line) clear, because the bit describes a context in the
  half-open table.
* A TCP flow whose insert finds no place, at its first insert or at a retry,
  ends with one table-full record and no flow-end record, and its later
  frames are untracked, and its retained spans are released without a
  release record. The model takes such a point as a first insert without a
  place. A flow that a test names in ``full_at_retry`` may instead have been
  refused first and found no place at its retry. Which of the two happens
  depends on timing, and they differ only in the refusal and the retry's
  lookup, so each such flow lets REFUSED_INSERTS and LOOKUPS lie one above
  the model's count. Such a test sends no frame of the flow between the
  refusal and the retry.
* The model does not follow the half-open table's ways, so PARK_REFUSED is
  expected to be 0, and no test parks four contexts in one set. The model
  expects WHEEL_NO_BLOCK to be 0 and no error record of codes 5 and 6.
* A conflict alert carries the sequence number and payload length of the
  frame that is dropped, the in-order segment or the later-arrived held
  frame.
* An unchecked overlap is not counted in HELD_DROPS.
* The specification gives no order of an eviction record's skipped ranges,
  so they are compared as a sorted set. Its count, the chunks freed, is the
  sum over the held frames of the frame length rounded up to 256 B.
* Which flow is evicted, and when, depends on timing. Each eviction record
  of reason 2 that the block writes is placed in the model before a frame of
  its flow that arrived less than 20 us before the event's time, or at the
  end of the run, and only at a point where the model's own release of the
  flow would announce exactly the event's ranges and free exactly its count
  of chunks. The ranges alone do not change while frames join the back of a
  run, so the count is what finds the frame after which the block drained
  the holder. The model's stream then skips exactly those ranges, with the
  automaton at the root after each. An event that fits no state of its flow
  fails the test.
* The victim is chosen some time before the drain that raises its event, so
  it is checked at every frame arrival and every other eviction event less
  than 5 us before its own event. The events are included because a write
  of SEGMENT_WATERMARK chooses victims between frames. At one of these
  moments it must hold the most chunks of every holder not itself evicted
  within the next 5 us, and among holders of as many chunks it must have
  reached its count last.
* SEGMENT_CHUNKS and SEGMENT_WATERMARK are written after reset and before
  the table clear, as RETAIN_PAGES is.
* SHARE and TABLE refusals depend on the write share and the holder table,
  which the model does not follow. Where a test leaves refusals open
  (``top_reasm_attack`` and ``top_holder_full``), a frame that the model held
  and delivered but that never left is taken as refused at its hold, and so
  is every frame that the model still holds at the end of a flow whose
  record names no holder. The model is then run again with that outcome.
  HELD_DROPS is checked between the model's count and that count plus the
  frames still held at the end. Every other test allows no refusal.
* The task of an eviction at the watermark takes its flow's cell by a
  directory lookup, so every eviction record of reason 2 that the model
  places counts one in LOOKUPS.
* A victim whose teardown reaches the store before its eviction task has
  its held segments released with one record of reason 3. Whether the store
  had already chosen it then depends on timing, and a task sent for it
  still takes a directory lookup and gives up nothing, so no record. A test
  names such flows (``teardown_races``), and each one released by its
  teardown lets LOOKUPS lie one above the model's count.
* A test that preloads records hands each preloaded flow to the model as a
  flow with its record and context, ESTABLISHED for TCP, before the first
  frame. Every rerun of the model with other decisions of the block
  (section 2.4) starts from the same preloaded flows.
* Which frame the page share drops depends on timing. Where a test gives the
  model the frames that the block dropped above the share (``top_drain``),
  each such frame counts in LOOKUPS, PAGE_LIMIT_DROPS and DROP_FRAMES and
  changes no state. PAGE_LIMIT_DROPS must be at least the number given.
* At read-back each frame of a run is compared, in sequence order, with
  every kept frame below it, not only with its neighbour, so after a frame
  is dropped the next one is compared with the frame before the dropped
  one, and a frame that reaches past its neighbour into an earlier frame is
  compared with that frame too. Of a differing pair the later-arrived frame
  is dropped. The frames reach the lane in sequence order, a dropped frame
  with its conflict alert, so no dropped frame comes ahead of a kept frame
  with a lower sequence number. When a kept frame starts above the end of
  the kept frames before it, the hole is skipped as a gap and reported in
  the log.
* The retained copy starts a direction's span empty at its scan point. A
  segment that the retained copy drops (acknowledgement above the scan
  point, a difference, RETAIN_WINDOW or no free page) changes no state: its
  packet and byte counts are not kept and its own acknowledgement moves
  nothing.
* A stripped segment is counted in STRIPPED only. Its direction's packet,
  byte and flag counts stay, and it is not counted in RETRANSMIT. Its
  acknowledgement and window still act on the other direction, and it sets
  the flow's last time.
* An in-order segment that starts below the acknowledgement point is
  stripped whole, so its bytes above the scan point are neither scanned nor
  retained, and the scan point stays.
* The acknowledgement of a held segment moves the point when the segment is
  held. An RST is checked for an acknowledgement above the scan point, but
  its payload is neither compared nor stripped.
* An in-order segment of a holding flow meets the retained copy before the
  segment store's comparison. A segment that the store then drops takes its
  appended bytes out of the span again.
* A read-back frame that would pass RETAIN_WINDOW moves the acknowledgement
  point up by the fewest whole pages of 4,096 that let it fit, keeping the
  point's offset inside its page, and restarts the span's age. One that
  finds no free page is delivered without being retained, and no counter
  counts it.
* A conflict alert of the retained copy carries the segment's own sequence
  number and payload length.
* Whether a comparison finds 16 others queued or in progress depends on the
  timing of the lanes and the memory, which the model does not follow. In a
  test that leaves it open (``top_syn_park``), a compared segment whose bytes
  equal the copy and that the block did not send was answered BUSY, so it is
  dropped, counted in RETAIN_BUSY_DROPS and changes no state (Hiddenite-DPI
  Architecture, section 7.1). RETAIN_BUSY_DROPS is then compared exactly.
* The holder index, retainer, retained page, acknowledgement distance and
  acknowledgement tick of the state line are not compared. The first three
  depend on allocation and the last on the wheel's position. The
  acknowledgement distance follows from the frames but is not modelled yet.
  The holder valid bit is compared, set when the flow still holds segments.
* A flow-end record's last time is compared in bits [63:10] only, because
  the record rebuilds the low bits from its own time.
* The window field of the state line is written only by a segment with ACK.
  A SYN-ACK's window is not scaled by its receiver, so it is kept divided by
  the SYN-ACK's own scale and rounded up. The Hiddenite-DPI Architecture,
  section 7.1, does not state this rounding yet.
* The store has RETAIN_PAGES less one usable pages, because page 0 is never
  used. A span holds the pages that it touches and none when empty.
* A release by RETAIN_AGE may come from 16 ticks before the span's age of
  16 x RETAIN_AGE ticks, because the age is kept in units of 16 ticks, to one
  tick and 3 us after it. A frame of the flow in between, or the end of a run
  there, is an open outcome, which the tests avoid and report as an error.

2.3 Model self-test
-------------------

``ref_selftest`` checks the model against independent values:

* crc32 of "123456789" (0xCBF43926) and the RSS Toeplitz verification value
  for 66.9.149.187:2794 to 161.142.100.80:1766 (0x51CCC178),
* flow ID, Toeplitz hash and direction of every generated frame against the
  generator ``dv/tests/gen_top_cases.py``, which computes them with Python's
  zlib and its own Toeplitz and key code,
* every hit and gap alert of the generated flows (``top_split`` and
  ``top_reasm_cut``) against the generator's own byte-level Aho-Corasick
  scan, which holds segments above the scan point and scans them once the
  scan point reaches them,
* hand-worked segment store cases: reversed segments scanned once and sent
  in sequence order before the fill, a fill whose bytes differ from a held
  frame, the ninth
  hole, a segment starting inside a run, a release at teardown with its two
  skipped ranges, and an eviction placed from a block event with the scan
  point after it,
* hand-worked handshake cases: a Fast Open SYN that leaves without its
  payload (checked by the parser for its lengths and checksums), a SYN-ACK
  acknowledging one byte more that is dropped with its alert, a second
  SYN-ACK whose ISN replaces the first, the payload scanned when sent again,
  data above the scan point before ESTABLISHED dropped, a SYN payload
  dropped by policy, and a refused holding flow that sends its held frame
  at the refusal with one event of reason 3 and its skipped range, then as
  a parked context drops a segment above its new scan point before its
  retry and takes the later ones in order,
* 20,000 scan steps of the loader image (decoded from its bytes) against the
  model's automaton,
* error class, key, buckets and fingerprint of every frame of the parser
  unit's generated cases (``parse_main`` and ``parse_mask``).

2.4 Refused inserts
-------------------

An insert that finds the insert queue full is refused (Interface
specification, section 4.5). Which insert that is depends on timing, so the
tests that meet refusals take each one from the block's output and run the
model with it. A refusal takes effect at the write-back after a frame of the
flow, and only where the flow then has a context that the write-back would
insert and has not been refused before. The model then applies these rules:

* REFUSED_INSERTS counts the refusal, and no table-full record is written.
* A TCP flow that holds segments releases them first, because a parked
  context holds none: its held frames are read back after their skipped
  ranges, scanned and sent in order, and one eviction record of reason 3
  announces the ranges from its scan points to its runs and is counted in
  EVICTIONS, as at a teardown. A TCP insert without a place releases them
  in the same way before the flow ends untracked.
* A TCP context is parked whole in the half-open table and retried by the
  flow table. Its frames go on from the parked context as from any other,
  except that a segment above a scan point is dropped and counted in
  PARKED_DROPS until the retry has inserted the flow. Its record then holds
  every field as if it had never been refused, its creation time and load
  number included.
* A UDP flow keeps no record, and its next frame finds none. It starts again
  with a fresh context (creation time, stream offsets from 0, the automaton
  at the root, verdict FORWARD) and is inserted by a later write-back.

The retry's moment is taken from the block's output as well. A parked
flow's segment above its scan point is taken as dropped while the block did
not send it, and the first such segment that the block sent ends the
parking, so the retry came before it. The model checks the result by
PARKED_DROPS and by the flow's egress, hits and events.

The points are found from the output in two steps. A UDP flow whose record
holds a creation time later than its first frame started again at the frame
of that time, so it was refused after the frame before it. Every other flow
whose egress, hits, events or record differ from the model is then run with
a refusal at each point where it could have been refused, latest first, and
takes the point that moves its first difference furthest, if any point moves
it. A flow that still differs is searched again, because a UDP flow can be
refused again after it starts anew. Nothing is searched when REFUSED_INSERTS
and TABLE_FULL are 0. An insert that found no place also depends on the
table's contents at that moment, so a flow that wrote a table-full record is
searched the same way, and its point is taken as one that found no place:
TABLE_FULL counts it, the model writes the table-full record, and a TCP flow
ends untracked. The search places such a record by its flow alone, and its
other fields are left to the final comparison. The model is run once more
with the points taken, and the usual comparison judges the result, with
TABLE_FULL compared exactly.

A parked TCP context that held nothing and dropped nothing before its retry
leaves no trace but the count, so its refusal can't be placed.
REFUSED_INSERTS is therefore compared exactly, except in a test that forces
refusals on purpose (``top_syn_park``). There the count must lie between the
refusals placed and that number plus the TCP flows inserted without a placed
refusal, and the test requires at least one refusal and at least one refused
holding flow.

A refusal taken to cover a fault still counts in REFUSED_INSERTS, so the
comparison fails. ``ref_refuse`` checks this on a model-only run of UDP flows
refused once, twice and after their last frame, a TCP flow refused at its
handshake that drops a segment while parked and a TCP flow refused while
holding a segment. Its six refusals must be found with no difference, and
each planted fault in the table below must fail the comparison. A second run
adds a refusal of a TCP flow after its last frame, which leaves no trace. It
must fail where refusals are compared exactly, pass where they are left
open, and fail again with REFUSED_INSERTS one above the open bound.

======================================== =========================================
Planted fault                            Must fail on
======================================== =========================================
REFUSED_INSERTS one too high             the counter
REFUSED_INSERTS 0                        frames, hits, records and counters
a hit block's base offset one too high   the hit block
a table-full record for a refused flow   the record and the counters
no eviction record of the holding flow   the missing eviction record
PARKED_DROPS 0                           the counter
======================================== =========================================

3 Tests
=======

3.1 Test list
-------------

The top-level tests are listed in the table below. Each is
``dv/top/tests/tb_<name>.sv`` and is registered in ``dv/top/tests.mk``. Unless
the table says otherwise, a test compares egress, rings, counters and HBM
records with the model.

====================== ==========================================================================
Test                   Stimulus and checks
====================== ==========================================================================
ref_selftest           model against independent values (section 2.3), no design
ref_refuse             the search for refused inserts (section 2.4) on a model-only run, with
                       six planted faults that must each fail the comparison and a refusal
                       that leaves no trace, no design
top_smoke              four UDP flows with one pattern of each action class, three IPv6
                       TCP connections with a literal split across two segments, one FIN
                       teardown
top_random             80 random flows (IPv4 and IPv6, tags, TCP with teardown, UDP),
                       mixed sizes, patterns in 20% of frames, egress ready 70%,
                       ingress gaps 10%
top_malformed          use case 6: every error class 1 to 12 built from live flows'
                       frames (runts, truncated headers, long headers and chains,
                       lengths, checksums, fragments, other protocols, land, TTL) with
                       ERR_DROP set for half of them, interleaved with the live flows;
                       the live flows' records show that no context was touched
top_corners            one flow's frames with gaps of 0 to 119 cycles (a frame in the
                       cycle the last reference returns), a second frame while the first
                       waits on a 350 to 400 ns context read, and two keys with equal
                       crc32 (so equal bucket1) from the generated cases
top_reset_access       a register read and an ingress frame offered in the first cycle
                       after each of three resets; the harness checkers require both to
                       be accepted at once; then a register read or write offered in the
                       cycle in which rst_n falls, 12 times, none of which may be taken
top_reset              three resets in mid-traffic at different depths, each followed by
                       the start-up sequence; the traffic after the last one is checked
top_rejoin             DR-1: a second frame after every gap of 0 to 259 cycles behind a
                       new UDP flow's first frame (all cycles of its insert), and a late
                       ACK after every even gap behind a FIN teardown (all cycles of the
                       delete); the table must hold exactly one record or none
top_slow_writeback     DR-2: HBM latency of 2 to 3 us while 240 frames of 16 flows arrive
                       at random gaps of 0 to 800 cycles; at least 20 frames must arrive
                       while a write to one of their flow's candidate records is open on
                       the HBM port (AW accepted, B not yet returned)
top_fast_flow          DR-7: every tenth frame of IMIX traffic at 100 Gb/s belongs to one
                       flow of 1,500 B frames (about 31 Gb/s, three times the finding's
                       10 Gb/s); no ingress stall, every other flow unharmed, the fast
                       flow may lose frames at its reference cap (REF_CAP_DROPS must
                       equal its loss)
top_mem_errors         DR-8: a failed state-line write (the failed record read, the key line
                       alone and the state line alone, record deleted, next frame
                       starts the flow again), a failed key-line write (two reads per
                       lookup, record kept, flow untracked) and a record read that fails
                       once (second pass, record deleted without a flow-end record, next
                       frame starts the flow again); error records, MEM_ERRORS and
                       ERR_STATUS
top_split              use case 2: the generated TCP flows with each literal cut at every
                       byte position across 2 to 4 segments, interleaved with each other
                       and with 100 UDP flows, some with their data reversed
top_line_rate          use case 1 and DR-14 at TABLE_BUCKETS 22: 2^20 flows (UDP and TCP, one
                       in eight with a mirror verdict) preloaded, both lines of each record
                       served by the HBM model and its fingerprint set through the
                       testbench preload; then 8,000 UDP frames of 64 B, 3,000 IMIX frames,
                       150 frames of 9,000 B and 6,000 TCP frames of 64 B with payload at
                       100 Gb/s, each frame of a flow not seen before, so every frame reads
                       its context from HBM (150 to 400 ns, reordered by ID); prints per
                       phase the rate taken on ingress, stall cycles, the peak of context
                       reads outstanding (AR to last R with source 0 in the ID), peak pages
                       and HBM read and write beats per second; fails on any ingress stall,
                       any loss, a rate below 100 Gb/s (to two clock periods of the arrival
                       span), more than 64 context reads outstanding, a lookup that joins a
                       resident cell, and in the TCP phase on any read other than context
                       reads or more than 2.18 context read beats per frame
top_new_flows          DR-29: 10,000 UDP flows of one 64 B frame each at 100 Gb/s, every frame
                       a new flow, TABLE_BUCKETS 16 (load under 0.08); prints the inserts,
                       REFUSED_INSERTS, the HBM write beats per second of arrival time and
                       per frame, and the beats of bursts addressed to the timer region with
                       their share of all write beats; fails on any ingress stall, a rate
                       below 100 Gb/s or any refused insert; the flows left without a record
                       must number REFUSED_INSERTS
                       plus TABLE_FULL, with one table-full record for each of the latter
                       and ERR_STATUS bit 3 set only by them, and INSERTS must count the
                       others; each flow without a record is sent again after its cell has
                       left, starts anew (section 4.4 of the specification) and must then
                       be inserted, and 200 second frames of other flows must find their
                       records; the model takes the refusals from the block (section 2.4)
top_syn_flood          use case 4 and DR-19 at TABLE_BUCKETS 18 with WINDOW_CHECK set:
                       100,000 established TCP flows preloaded as in top_line_rate (one in
                       eight mirror, one in sixteen drop), 1,000 of them sending 64 B data
                       with literals, beside 120 Mpps of SYNs from random sources, each
                       source port chosen so that every half-open set but one takes one
                       SYN per round in a random order, over 12 rounds (three turnovers
                       of its four ways); real
                       connections: two whose SYN-only entry is pushed out before the
                       SYN-ACK (with and without the scale option), one answered entry
                       that sees 12 SYNs in its set before the final ACK, and four
                       answered handshakes in one set whose oldest is pushed out by one
                       SYN; the model keeps a half-open table of its own; fails on an
                       ingress stall, a table write to any line but the state lines of the
                       flows with traffic and the candidate slots of the completed
                       connections, a record of a flow without traffic that changed, a
                       deletion or eviction, and any difference from the model (the
                       rebuilt and answered connections inserted and scanned, the pushed
                       out one untracked)
top_retransmit         DR-3 and DR-16: TCP timestamps on both ends; a first copy of bytes
                       1000 to 1099 with an old timestamp is scanned and forwarded, then a
                       copy with a drop literal must be dropped with a conflicting-overlap
                       alert, an equal copy must leave, and a changed copy sent after the
                       receiver's acknowledgement must leave stripped (checked by Scapy)
top_rst_ahead          an established connection with WINDOW_CHECK set and its record in
                       HBM; an RST at scan point S + 1000, then the data S to S + 999 in
                       two segments with a mirror literal split across them, RSTs below
                       the new scan point and ahead of the other direction's; the flow
                       must keep its record and the data must be scanned, then an RST at
                       exactly S + 1000 ends it with one flow-end record (reason RST)
top_reload             a UDP flow with three bytes of a four-byte literal in each
                       direction and a TCP connection with the same in one direction go
                       idle; PAUSE, STATUS.DRAINED, a second image whose state of the same
                       number completes another literal on the next byte, resume; the
                       next byte must give no hit, a fresh literal of the new image must,
                       a new flow scans with the new image, STATUS counts the load and
                       the state lines carry the load number
top_page_share         four UDP flows of 9,000 B frames at 10 Gb/s each beside 60 Gb/s of
                       benign 9,000 B frames from 200 flows (30% TCP, patterns in 20% of
                       frames), 400 frames at 100 Gb/s; ingress must never stall, every
                       benign frame must leave as the model says, the fast flows must
                       lose frames above their page share and the drop counter must
                       equal their loss
top_drain              R1 of the Hiddenite-DPI Architecture, section 4.2, through the ports:
                       51 UDP frames of 9,728 B, whose context reads take 130 us, hold
                       1,938 of the 2,048 pages, while each trial opens a TCP connection
                       whose insert first reads a record with its own fingerprint (every
                       other HBM answer 700 ns); its next frame (1 page, 200 bytes) rejoins
                       the draining cell, and its last frame (14 pages) follows at the
                       largest gap at which the page share still drops it, found by a
                       binary search; the insert's key-line write is then moved one cycle a
                       trial across the last frame's lookup, at that gap and one less, 20
                       trials; fails if no trial drops the last frame with the key-line
                       write 18 to 21 cycles after its final beat, if a connection's record
                       differs from the model after two more frames, if a connection has
                       other than one flow-end record after its FIN exchange, if
                       PAGE_LIMIT_DROPS differs from the frames dropped, or on any other
                       difference from the model
top_wb_throttle        DR-2: 12 TCP connections (IPv4 and IPv6, with and without window
                       scale); the HBM takes no request for 200 to 600 cycles at a time
                       and then opens for 10 to 60, while each of 160 data segments is
                       followed after 0 to 400 cycles by one or two pure ACKs of its flow,
                       so ACKs rejoin cells whose write-back waits for the write port;
                       the state lines must hold the latest packets, flags and window edges
top_jumbo_pages        DR-14 at TABLE_BUCKETS 12: 96 UDP flows inserted by 60 B
                       frames, then 160 frames of 9,000 B at 100 Gb/s, one flow after
                       the other so that none has two frames in flight; prints peak pages
                       and the rate taken, and fails on any ingress stall or loss, a peak
                       above the store's 2,048 pages or a rate below 99 Gb/s; refused
                       inserts are taken from the block (section 2.4)
top_rejoin_span        DR-1 measured: the sweeps of top_rejoin in steps of one cycle (0 to
                       279) for the insert and the delete, each placed against the write
                       of the flow's key line on the HBM port; each sweep must have
                       frames on both sides of that write
top_malformed_policy   use case 6 under both settings of every ERR_DROP bit: the next
                       client frame of three TCP connections and two UDP flows (IPv4 and
                       IPv6, tags, an extension header) sent 23 or 24 times, each copy
                       broken once or twice (runts, truncation in the L4 header, IPv4
                       options and an extension, lengths, frames over 9,728 bytes, IP and
                       L4 checksums, headers ending past byte 255, chains of three
                       extensions, non-IP, fragments, other protocols, land, TTL), first
                       with the odd classes dropped and then the even ones, beside the
                       servers' data; header ends at byte 254 (a flow frame) and 258; a
                       SYN and a UDP frame with bad checksums on unseen tuples; then the
                       intact frames complete the literals (IPv4 UDP checksum 0 is
                       valid), and a FIN, a drop literal and an RST end the connections.
                       Frames come from ``dv/tests/gen_policy_cases.py``, whose parser
                       reference gives the class of every frame, checked against the
                       model's
top_accounting         use case 5 with TICK_NS 16 (a wheel turn is 65,536 ns): established
                       connections (timeout 71,680 ns, longer than 4,095 ticks),
                       half-closed and closing ones (5,120 ns), FIN and RST teardowns,
                       RSTs away from the scan point, UDP flows (8,192 ns), UDP flows kept
                       alive to 42 us, flows started again after their expiry (UDP and a
                       new handshake), a segment of an expired connection (untracked), UDP
                       flows whose deadlines fall across the wrap, and a connection still
                       in HBM at the end; every flow-end record must match the model, its
                       time must lie within one tick plus 3 us of the deadline (of the last
                       frame for a teardown), and every live record must hold a valid timer
                       field
top_expiry_race        DR-6 and DR-4: 640 UDP flows, each meeting one packet from the other
                       end 0 to 639 cycles after the expiry task's read of its key line
                       (read ID source 1, after the wheel's read of the record), one cycle
                       apart, and 100 more placed from 40 cycles before the deadline; every
                       packet must be counted once, in the record that ends the flow or in a
                       record of its own, no record may be formed before its deadline, and
                       both outcomes must occur. Then 210 UDP flows with both buckets in 128
                       buckets (load 0.59), the second group inserted while the first
                       expires; at least one flow must be seen in a second slot, and every
                       flow must expire as the model says, with refused inserts taken from
                       the block (section 2.4). The deadlines are closer than the wheel
                       visits them, so record times are not held to one tick here
top_reload_race        DR-25: 64 connections, each visited by the wheel after a reload while
                       still active, so that the visit sends a renumber task; the first half
                       of a literal races it 0 to 504 cycles after the visit's read, in
                       steps of 8, and the second half must then hit
top_reload_wrap        DR-20 and DR-25: 257 loads of a one-literal image with one UDP flow
                       idle in HBM holding four bytes of the literal, TICK_NS 16; exactly
                       the load whose number would reach STATUS.LOAD_FLOOR is refused, the
                       loads go on once the sweep ends, and after the last sweep the flow's
                       last two bytes must not complete the literal
top_reasm_cut          use case 2: every literal cut at every byte position across 2 to 4
                       segments, each cut sent in order, reversed and shuffled (162 TCP
                       connections, every fifth stream from 3 bytes below 2^32), interleaved
                       with 500 UDP flows, from ``dv/tests/gen_reasm_cases.py``; every hit
                       must also equal the generator's, and the streams must equal tshark's;
                       refused inserts are taken from the block (section 2.4), and a benign
                       flow that loses hits to one still fails on the generator's hits
top_reasm_attack       use case 3 at 100 Gb/s with SEGMENT_CHUNKS 8,192 and SEGMENT_WATERMARK
                       512 at TABLE_BUCKETS 15: 10,000 established flows preloaded as in
                       top_syn_flood each hold a hole open with one 62 B segment 200 bytes
                       above the scan point, beside 160 benign TCP connections of eight
                       segments of 1,000 to 1,250 B with literals (every tenth from below
                       2^32) and 120 attack connections that hold nine holes (the ninth
                       refused, every sixth such flow released by an RST at its scan
                       point), send held frames and in-order fills whose bytes differ from
                       the held ones (conflicts before and at read-back), or hold a copy
                       that starts inside a run of three (held after a walk of the run)
                       and a segment over three runs (unchecked overlap), every fourth
                       from 150 bytes below 2^32, 40% of the offered bytes in all; the held
                       segments pass the watermark, so the largest holders are evicted
                       during the run, and segments below an evicted flow's new scan point
                       meet the retained copy, which the model keeps at the reset settings;
                       refusals of the write share and holder table and
                       refused inserts are taken from the block (sections 2.2 and 2.4);
                       prints the attack share, eviction records, evictions at the
                       watermark, peak held chunks and refusals; fails on an ingress stall,
                       a benign frame not held or lost, any difference from the model, no
                       eviction at the watermark, a benign flow with an eviction record,
                       a count of them other than the model's
                       releases and evictions, a benign hit that differs from the
                       generator's, or a benign stream that differs from tshark's
top_reasm_directed     a segment that fills a hole and overlaps the bytes below the scan point
                       and a held frame, one that joins two held runs, and the same fill with
                       a changed byte (conflict, then the true fill); DR-15: twelve
                       connections hold frames at 100, 200 and 300 before any of them gets
                       its segment over 0 to 399 with a literal across the first held frame,
                       then three more whose first fill changes a byte inside each held frame
                       in turn; nine
                       holes with one segment over all of them; a segment starting inside a
                       run of three; an RST at the scan point of a flow holding runs in both
                       directions, which must give one eviction event with three ranges
top_reasm_fill         DR-13 scaled: three held frames of 4,000 B filled while 40 frames of
                       9,000 B from other flows arrive at 100 Gb/s; fails on any ingress
                       stall, a peak above 2,048 pages or any difference from the model
top_ret_legit          DR-22 and legitimate TCP against the retained copy: a fast
                       retransmission of the oldest unacknowledged segment, a selective
                       resend of the 12th of 16 segments in flight, a spurious resend across
                       the acknowledgement point (stripped whole), timeout resends below it
                       (IPv4 with timestamps, IPv6 with a tag and an extension header),
                       keep-alive probes with a byte (stripped) and without one (left
                       unchanged), zero-window probes and sequence numbers across 2^32;
                       each stripped frame that leaves goes into a
                       capture with its ingress frame, and ``dv/tests/check_capture.py``
                       checks with Scapy that only the payload is gone and that the lengths
                       and checksums are right
top_ret_forged         a forged acknowledgement of every forwarded byte, then a changed
                       resend below it (must leave stripped); a forged acknowledgement above
                       the scan point (dropped, so the bytes above the true acknowledgement
                       point are still compared and a changed copy is dropped); a changed
                       resend across the acknowledgement point (stripped whole); apart from
                       the model, no payload byte may leave that differs from the first copy
                       of its offset
top_ret_window         DR-21 at RETAIN_WINDOW 4: the acknowledgement point 100 bytes into a
                       page and the span filled to the last byte of its fourth page across
                       the 2^32 wrap; a one-byte segment and a segment across the page end
                       are dropped, resends at the acknowledgement point are compared (the
                       changed one dropped with an alert) and one from below it is stripped,
                       and after an acknowledgement past the first page the refused segment
                       fits and the next page is refused
top_ret_slide          RETAIN_WINDOW 4 with the acknowledgement point 100 bytes into the
                       first page and a frame held at the start of the fifth; the in-order
                       bytes fill four pages, the held frame's read-back must move the point
                       up one page (RETAIN_SLIDES 1), a resend below the moved point must
                       leave stripped and resends at it are compared (the changed one
                       dropped with an alert)
top_ret_stale          DR-23 with RETAIN_PAGES 256, RETAIN_AGE 10 and TICK_NS 512: 246
                       connections each leave a 300-byte segment unacknowledged beside four
                       benign bulk flows (IPv4 and IPv6) with resends before their
                       acknowledgements; once every frame of the bulk flows has left the
                       block, seven more stale connections meet the full store one at a
                       time and a benign resend still finds its copy; after
                       the latest release time each stale span of the first phase must have
                       exactly one release record (RETAIN_RELEASES) with the model's
                       acknowledgement point, scan point and page count, and no benign span
                       any, resends of released bytes leave stripped and the refused
                       segments find pages
top_ret_flood          use case 1 at 64 B frames (1,500 preloaded UDP flows at TABLE_BUCKETS
                       12, each frame a context miss) with a 64 B resend of one of 64 attack
                       connections between every two frames, half of them with one byte
                       changed; prints the context read beats per frame and fails on an
                       ingress stall, more than 64 context reads outstanding, a context
                       read that ends over 2 us after the last arrival, a changed copy that
                       leaves, a refused resend counted neither as busy, at the reference
                       cap nor as a conflict, and a flood with no busy drop
top_ret_both           use case 1 with both directions retained at TABLE_BUCKET_BITS 12: 1,000
                       of 4,096 preloaded established TCP flows (one in eight mirror) send six
                       rounds of 64 B frames with 6 payload bytes at 100 Gb/s, each round in
                       a new order and the other direction of the round before, so every
                       frame after a flow's first appends to its own span and acknowledges
                       the whole of the other; prints the rate, stall cycles and HBM read and
                       write beats per second by source; fails on any ingress stall, a frame
                       that does not leave, DROP_FRAMES above 0, a rate below 100 Gb/s (to
                       two clock periods of the arrival span) and any difference from the
                       model, the retained-copy counters included
top_syn_payload        DR-28: 3,072 SYNs with one byte of payload, padded to 80 bytes, at
                       120 Mpps from random sources, twelve into each of 256 half-open sets
                       (three turnovers of their ways), ALERT_RATE 1,000, then one
                       connection with literals;
                       every SYN must leave with its payload removed as the model says, no
                       HBM write may address the segment region or the retained store, no
                       retained-copy counter may count, no event other than the SYN-data
                       alerts may be written for a flood flow, each written SYN-data alert
                       must be one the model raised and their number must fit the rate,
                       ALERTS_DROPPED must count the rest, and ingress must not stall;
                       prints the SYN rate and the HBM write bursts by region
top_fast_open          DR-28: two Fast Open clients (IPv4 and IPv6, one with window scale)
                       whose SYN payload with a literal leaves removed and is scanned when
                       sent again after the handshake, a SYN-ACK with payload, data above
                       the scan point before the final ACK (dropped, then held and scanned
                       when sent again), and with SYN_DATA_VERDICT changed to drop a SYN
                       with payload dropped and the client's plain SYN after it, then a FIN
                       teardown; the model takes the policy from the frame after its write
top_synack_ack         DR-28: SYN-ACKs that acknowledge one, two and 255 bytes past the
                       initiator's ISN plus one (one after a Fast Open SYN of 60 bytes), each
                       dropped with an alert of reason 6 and counted in SYNACK_DROPS before
                       the right SYN-ACK completes the handshake, and two SYN-ACKs of
                       different ISNs where the later one's ISN must be the responder's
top_syn_park           DR-27: 96 connections in 96 half-open sets; their final ACKs arrive
                       while the HBM takes no request, so inserts back up and are refused,
                       every one with a held segment and a second segment above the scan
                       point after the ACK, resuming 30 cycles apart, while eight flood SYNs
                       go into each of those sets;
                       then the HBM opens, the retries insert the parked contexts, and every
                       connection sends its stream in order with the dropped segments again,
                       the segment at offset 100, which compares retained bytes, in a second
                       pass 30 cycles apart after the read-backs of the first have ended, so
                       that few comparisons run at once; a second-pass segment that did not
                       leave (a busy drop) is sent again, up to three times;
                       the model takes the refusals and retries from the block (section 2.4)
                       and the busy drops from its egress (section 2.2), and runs the
                       retained store, which strips the resent bytes that a
                       release skipped, and every connection must end with its record and its hits; fails on
                       no refused insert, no refused holding connection (one eviction record
                       of reason 3 each, its held frames sent in order), a second-pass
                       segment still not sent after its third resend or any difference
                       from the model; prints
                       REFUSED_INSERTS, PARKED_DROPS, PARK_REFUSED, RETAIN_BUSY_DROPS, the
                       resends and the stall cycles, of which the stall cycles are not
                       judged, because the port is closed for 4,000 cycles on purpose
top_ret_horizon        DR-26 with TICK_NS 512, RETAIN_AGE 2 (32 ticks), WHEEL_HORIZON 32 and
                       TIMEOUT_EST 300,000 units (0.31 s): six connections (two from 100
                       bytes below 2^32, two over IPv6) leave 300 bytes unacknowledged, and
                       each span must be released once within the model's window of
                       RETAIN_AGE, its resend then stripped (checked by Scapy); four UDP
                       flows with TIMEOUT_UDP 60 units, four horizons, must expire with
                       their flow-end records within one tick and 3 us of the deadline
top_reset_held         16 connections hold three segments in the client's stream and two in
                       the server's above a hole, half of them are being filled and read
                       back and 20 other flows' frames are in flight when a reset of 6 cycles
                       comes; after the start-up sequence the same tuples open again with
                       new ISNs, hold, fill and end by RST, and are compared with the model
                       from their own starts, with HELD_SEGMENTS counting exactly the 80 new
                       holds
top_reasm_evict        SEGMENT_CHUNKS 256 and SEGMENT_WATERMARK 64; a connection holding 43
                       chunks in five runs of both directions beside ten holding 15 chunks
                       each gets its RST at the scan point right behind its last frame,
                       which takes the store past the watermark (a teardown meeting the
                       eviction of the largest holder, either order accepted); then four
                       connections with both buckets in a region of 128 buckets hold 30
                       chunks each beside four outside holders of 20 while 90 new UDP
                       flows go into the region, so the store crosses the watermark once,
                       and after the drain the region holders' last runs of 10 chunks
                       cross it again while 90 more UDP flows fill the region to 0.72 of
                       its slots, so inserts move flows beside both evictions; no more
                       than 211 chunks are ever held, so no hold can be answered SHARE;
                       the retained copy is modelled, so the fills of the evicted flows
                       are stripped; fails on fewer than two evictions at the watermark,
                       no eviction record of the first connection, a flow with more than
                       one, or any difference from the model, the held-segment and
                       retained-copy counters included
top_holder_full        16,584 established flows preloaded at TABLE_BUCKETS 15; the first
                       holds 70 chunks in one run, then every other flow sends one 62 B
                       segment above its scan point at line rate, 200 more holders than the
                       holder table's 16,384 entries; refusals of the holder table are taken
                       from the block (section 2.2); fails on an eviction record count other
                       than one, an eviction of any flow but the large holder, no HELD_DROPS,
                       HELD_SEGMENTS above what the table's entries allow, an ingress stall or
                       any difference from the model
top_expiry_busy        TICK_NS 300, TIMEOUT_EST and TIMEOUT_UDP 3: eight connections send a
                       segment every 1.5 us while 48 UDP flows of one 9,000 B frame each keep
                       every lane busy; no connection may expire while it sends, and each expires
                       once after it stops
top_expiry_late        96 UDP flows whose second frame runs in the cell 0 to 475 cycles after the
                       expiry task's read: the frame is counted in the flow-end record and
                       scanned as the continued stream, its hit reported once
top_ctx_error          the context read of an established connection's next segment answered
                       SLVERR: the flow is untracked from that frame on, its record deleted, and
                       no later frame of either direction held or dropped
top_synack_repeat      a SYN-ACK repeated after responder bytes in SYN_RCVD (hits once), a
                       responder segment that acknowledges the initiator's ISN plus one (SYN_RCVD
                       kept, resend stripped), and a flow whose initiator never acknowledges (no
                       record)
top_clear_expiry       a table clear started with expiry tasks of 160 UDP flows in flight must
                       end, after which new flows run and expire
top_load_admit         an automaton load started with CTRL.PAUSE clear while 12 connections send
                       ten segments each: every occurrence reported once by one image or the
                       other, no false hit
top_reuse_created      a new connection on an old record's slot, joining one cell: its key line
                       takes the new SYN's time as created, and its flow-end record gives it
top_ipv6_routing       UDP flows and TCP connections over IPv6 with a type 2 routing header in
                       transit (some behind a destination-options header), checksums over the
                       final destination computed by the model: no error class, every hit
                       reported
top_seg_error          a failed chunk write, a failed read-back and two failed read-back bursts
                       of held segments: each lost frame announced by an eviction record of
                       reason 4 with its range and counted in DROP_FRAMES
top_seg_shrink         SEGMENT_CHUNKS cut from 4,096 to 256 with 292 chunks held: every segment-
                       region write after the cut within the region, every held frame delivered
top_ret_error          a retainer-line read of one connection's comparison answered SLVERR, then
                       another connection's exact resend: forwarded as a retransmission, and the
                       block drains
top_seg_ranges         an RST at the scan point of a connection holding one range: the unused
                       ranges of the eviction record are zero
top_seg_copy           copies starting inside the first frame of a two-frame run, exact and
                       changed: held, compared at read-back, no unchecked alert
top_disabled_policy    frames of every error class and valid frames with CTRL.ENABLE clear, under
                       DISABLED_DROP set and clear: every frame takes the disabled action
top_ring_irq           IRQ_COUNT 1 and host write responses 5 to 120 cycles late, with a handler
                       that reads the producer offsets on irq: no record left published and
                       untaken with irq low
top_timer_read_error   a timer block read answered SLVERR four times: one error record of reason
                       6, the other flows expire, no assertion
top_timer_write_error  a timer block write answered SLVERR once: an error record of reason 2,
                       the block's seven entries counted lost in a record of reason 6 when its
                       reads fail, every other flow expires, no assertion
top_seg_order          eight connections whose held runs mix genuine frames with forged copies
                       that arrive earlier or later: a frame after a dropped one that differs
                       only from the frame before the drop, whether the dropped frame is the
                       later or the earlier of its pair in sequence, a dropped frame ahead of a kept
                       lower one, a forged frame below the first-arrived one, a frame that
                       reaches past its neighbour into an earlier frame, a genuine frame held
                       20,000 cycles before its forged copy, a kept frame behind a hole that
                       only the dropped frame covered, and a release by RST of two runs, the
                       first ending in a dropped frame; fails on a conflict alert count per
                       connection other than the case's, a forged literal scanned (a mirror
                       verdict) or any difference from the model
top_evict_largest      SEGMENT_CHUNKS 512 and SEGMENT_WATERMARK 200: holders of 100, 120 and
                       70 chunks, in frames of two, enter the class of 64 to 127 chunks in that
                       order, and a fourth connection's 12th frame crosses the watermark; then holders
                       of 120, 70 and 100 chunks and a watermark raised to 400, a deficit of
                       178 chunks; last, a holder of 300 chunks whose first segment comes in
                       the cell of its own insert, and a small holder that crosses the
                       watermark of 200; fails unless the first case evicts only the 120-chunk
                       holder, the second only the 120- and 100-chunk holders and the third
                       only the early holder, each with one record of reason 2 whose count is
                       its chunks, or on any difference from the model, which checks every
                       victim against the exact counts
top_evict_insert_cell  SEGMENT_CHUNKS 256 and SEGMENT_WATERMARK 222: a connection sends five
                       segments of 1,400 bytes above a hole of 100 bytes right behind its ACK,
                       so every hold comes in the cell of its own insert, then eight others
                       each hold one chunk above a hole until the region falls below the
                       watermark, and the early connection goes on after its eviction;
                       fails unless the early holder alone is evicted, with one record of
                       reason 2 that carries its slot and frees its 30 chunks, or on any
                       difference from the model (one record of reason 5, slot 0xFFFFFFFF,
                       before the binder sent the store its slot)
top_parked_release     RETAIN_PAGES 256: 48 holding connections and four targets complete their
                       handshakes with the HBM port closed behind 64 new UDP flows, so inserts
                       are refused and parked; the targets' buckets lie in a region of 64
                       buckets that UDP flows with both buckets in it fill first (192, then
                       48 a round) until none of its 128 slots is free, because a relocation
                       can place a target in any free slot of the region, so the targets
                       find no place at the
                       first insert or at the retry after a refusal, which leaves one refusal
                       and one lookup open for each (section 2.2); then 128 probe
                       connections take the store's 255 usable pages; fails when a region
                       slot is still free after 12 fill rounds, and
                       unless every target writes one table-full and one eviction record, a
                       holder is refused, no flow writes two eviction records, and egress,
                       hits, events, counters (the retained store's included) and records
                       match the model, which sends the refused holders' held frames and
                       frees the targets' spans
top_seg_inside         copies, equal and with other bytes, that start inside runs of three and
                       four held frames, then the in-order segment; fails on an alert where no
                       copy differs, a missing one where one does, UNCHECKED, or any
                       difference from the model, which holds and compares every copy
top_new_flows_latency  TABLE_BUCKETS 13, HBM answers in 150 to 400 ns: 4,000 UDP flows of one
                       60 B frame each at 148.81 Mpps, random addresses and ports, under four
                       seeds, each from reset; prints per seed the rate, the stall cycles with
                       the first and the longest run, REFUSED_INSERTS and TABLE_FULL; fails on
                       any ingress stall, a rate below 100 Gb/s or any difference from the
                       model, which takes the refusals from the block (section 2.4)
top_clear_visit        TABLE_BUCKETS 10, TIMEOUT_UDP 6 units, every HBM answer after 300 ns:
                       five points of tick period (100 to 300 ns) and wait after the first
                       expiry record of 160 new UDP flows, at each of which CTRL is written 0
                       and CTRL.TABLE_CLEAR is aimed at the first response beat of the wheel's
                       next block read (-1 to +1 cycles); fails when CLEAR_BUSY stays set
                       longer than the start-up clear plus 256 cycles, a record of a cleared
                       flow differs from the model's, comes outside its window or after the
                       clear ends, or is formed more than 2 us after the clear write for a
                       flow whose window opened after it (a task lookup offered before the
                       clear may wait for the flow table's part of it), no record comes by
                       the next flows' window, no point has a block-read beat in the clear
                       write's cycle, or flows on cleared tuples after the last clear are not
                       new or do not expire in their windows.
                       The window of a cleared flow closes one tick and 3 us after the later
                       of its deadline and its timeout counted from the end of the 1,024 ns
                       unit in which its key line was written, because an insert is placed
                       from its notice (Hiddenite-DPI Interface, section 7.2)
top_ret_alert_length   20 connections, each with 2,000 bytes in order in one direction and none
                       acknowledged, then one resend each, in both directions: changed resends
                       across the scan point (1 to 300 bytes below it and 1 to 600 above, five
                       fixed and one drawn), changed resends wholly below and ending at the
                       scan point, an equal resend across it and one whose retained-copy read
                       is answered SLVERR; fails unless every changed resend is dropped with one
                       conflict alert that carries its sequence number, direction and payload
                       length, the failed read is forwarded with one gap alert of the bytes
                       below the scan point, RETAIN_CONFLICTS and MEM_ERRORS count them, or on
                       any difference from the model
====================== ==========================================================================

The page share test keeps its benign frames at 9,000 B, the size that needs
the most pages, so the run is short in frames (400) but long in time, about
290 us of arrivals and the scan of the fast flows' queued frames after them.

``top_line_rate`` preloads 2^20 flows into a table of 2^22 buckets and
``top_syn_flood`` 100,000 flows into 2^18 buckets, as use cases 1 and 4 ask.
The HBM model answers a read of a record line that the block has not written
by building the line on demand from the flow's number, in the record layout
of section 4.2 of the specification, so the records take no memory until the
block writes them. The fingerprints are written into the on-chip banks by
the testbench preload (``hd_tb_preload``). The
preload binds a writer (``hd_tb_preload_tile``) into every instance of the
register-file model that the banks are tiled from. A writer that finds a
bank, half and tile in its own instance path forces the model's write port
for 128 cycles and writes the tile's rows, all 4,096 tiles at once, and the
others stay idle. Only that file names paths and ports inside the RAM
models. The models' arrays are not written directly, because each belongs to
its own ``always_ff``.

A table clear at full size sweeps 2^18 fingerprint rows, one per cycle, which
in simulation takes longer than the traffic. These two tests therefore clear
the table at 2^10 buckets, in the 8,192 cycles that the half-open table
needs, then write TABLE_BUCKETS and preload every row of the new size, the
rows without a record as zeros. The banks then hold what a clear at the new
size followed by the inserts would leave. The specification leaves the
table's contents undefined after such a size change until the next clear, so
the order is used by the testbench only, and the clear itself is covered by
every other test. In ``top_line_rate`` the preload of 2^20 flows raised the
peak memory of the run from 4.76 GB to 4.92 GB, and the whole run peaked at
6.5 GB. The preload reaches into the block, so these tests build
the block with themselves instead of sharing the prebuilt one. The model
starts each flow that carries traffic from its preloaded context, and the key
of its first frame is checked against the preloaded one.

Line-rate traffic is paced with 24 bytes of FCS, preamble and gap per frame,
because frames arrive without their FCS, so 60 B frames arrive at 148.8 Mpps.

Four tests of the retained copy are scaled down. ``top_ret_window`` and
``top_ret_slide`` show the window rules at 4 pages, because the full window of
255 pages needs about 1 MB through one lane, over a million cycles, so the
reuse of a page-table entry at 256 pages is not simulated. ``top_ret_stale`` uses the smallest store (256
pages) so that a few hundred connections fill it. ``top_ret_flood`` sends
3,000 frames over a table of 2^12 buckets, where use case 1 asks for 1M flows,
and ``top_ret_both`` 6,000 frames of 1,000 flows over the same table.
The flood's busy drops depend on timing, so a resend that did not leave is
taken as refused without a state change, and its conflict alerts are checked
by count.

The reassembly tests write the accepted ingress frames to a capture in
``build/capture`` and run ``dv/tests/check_streams.py`` on it. tshark's TCP
stream follow reconstructs every stream of the capture, and each direction
of the benign connections must equal the bytes that the model scanned. The
script also recomputes with zlib's crc32 every flow ID that the block wrote
in a hit block, an event or a record's key line, from the key in the record
or from the keys of the captured frames. A missing tshark or Scapy fails the
test. Streams with a conflict, an unchecked overlap or a release are left
out of the stream comparison, because tshark keeps the later copy of
differing bytes where the block keeps the first.

Use case 3 names 10,000 flows with holes held open. ``top_reasm_attack``
preloads 10,000 established flows, so that each opens its hole with one
frame and no handshake, and it sets the segment region to 8,192 chunks so
that the 10,000 holes reach the watermark within the run. Its 160 benign
connections carry the 60% of the offered bytes that the use case leaves to
benign traffic. The preload reaches into the block, so the test runs alone.
DR-13 names a 1 MB hole
fill, which one lane scans in 2.5 ms at one byte per cycle, over an hour of
simulation, so ``top_reasm_fill`` holds 12 KB.

3.2 Status
----------

The table below gives the result of each top-level test and the two
self-tests from the last run of the CI script on a fresh clone, with 8 cores,
except where a row names another run. The unit tests passed in the same run.

====================== ==================== ===================================================
Test                   Result               Finding
====================== ==================== ===================================================
ref_selftest           pass
ref_refuse             pass                 six refusals found, six planted faults fail, the
                                            traceless refusal passes only where left open
env_selftest           pass
top_smoke              pass
top_random             pass
top_malformed          pass
top_malformed_policy   pass                 every error class forwarded and dropped by its
                                            policy bit
top_corners            pass
top_reset_access       pass
top_reset              pass
top_rejoin             pass
top_rejoin_span        pass                 insert sweep with frames on both sides of the key-
                                            line write
top_slow_writeback     pass
top_fast_flow          pass
top_mem_errors         pass                 run alone in the event-driven simulator, seven
                                            read-error records
top_split              pass
top_rst_ahead          pass
top_reload             pass
top_reload_race        pass
top_reload_wrap        pass                 257 loads with one flow idle in HBM
top_page_share         pass                 105 of 160 fast frames dropped at the page share,
                                            no ingress stall, peak 1,119 pages
top_drain              pass                 32 trials, the last frame dropped in 24; largest
                                            gap with a drop 201 cycles; 6 trials in the case's
                                            window, one of which reached the case by a monitor
                                            in hd_cmgr (event-driven run alone); passes
                                            alone in Verilator, 141.1 s of run on a loaded
                                            machine, 6 trials in the window
top_wb_throttle        pass
top_jumbo_pages        pass                 100.0 Gb/s taken, no ingress stall, peak 1,134
                                            pages, REFUSED_INSERTS 0; run alone and in the last
                                            CI run
top_line_rate          pass                 2^20 preloaded flows (1,048,408 placed), 100.0 Gb/s
                                            in every phase, no stall, peak 55 context reads,
                                            peak 6.5 GB resident; run alone and in the last CI
                                            run
top_syn_flood          pass                 100,000 preloaded flows (99,942 placed), SYNs at
                                            119.9 Mpps, 12 writes in every half-open set, no
                                            stall, 98,942 idle records unchanged; run alone and
                                            in the last CI run
top_new_flows          pass                 100.00 Gb/s taken, no ingress stall, no insert
                                            refused (REFUSED_INSERTS 0), 2.14 HBM write beats
                                            per new flow (21,427 for 10,000 inserts, 1,427 to
                                            the timer region) with the tail blocks, in a run
                                            of the nine top-level aging tests
top_accounting         pass
top_expiry_race        pass                 203 packets joined the live flow, 170 the expired
                                            cell and 367 started a new one; in the relocation
                                            phase 23 of 209 flows moved, and 1 insert without a
                                            place (a path of four moves that ended in a full
                                            bucket) was taken from the block; run alone with 16
                                            movers (the last CI run, with four, failed on the
                                            count field of table-full records)
top_reasm_directed     pass                 run alone in the event-driven simulator; not run
                                            in Verilator since the run walk was added
top_reasm_attack       fail, known issue    all 1,058 eviction records of reason 2 placed by
                                            the model, 33 other eviction records and 33
                                            lookups more than the model, at least 20 victim
                                            checks and 19 frames taken as refused differ,
                                            1,204 errors, 3 handshake assertion failures, no
                                            ingress stall (Known Issues, section 4;
                                            event-driven run alone)
top_reasm_cut          pass                 no insert refused (REFUSED_INSERTS 0, 0 taken by
                                            the model) once the timer field went into the key
                                            line; 328 s run alone (before, 6 refused and the
                                            test failed)
top_retransmit         pass                 one conflict alert, the stripped copy passes the
                                            Scapy check
top_ret_legit          pass                 4 resends compared, 9 frames stripped, all 9 pass
                                            the Scapy check
top_ret_forged         pass                 no changed byte leaves, 2 stripped frames pass the
                                            Scapy check
top_ret_window         pass                 3 window drops, 5 resends compared, 2 conflicts
top_ret_slide          pass                 RETAIN_SLIDES 1, one conflict, the stripped resend
                                            passes the Scapy check
top_ret_stale          pass                 251 release records, 2 refusals for want of a page
                                            and 21 stripped frames as the model has, with the
                                            late phase sent once the bulk flows' frames have
                                            left; run alone
top_ret_flood          pass                 148.9 Mpps taken without a stall, peak 57 context
                                            reads, the last 487 ns after the last arrival; of
                                            1,500 resends 104 left, 1,294 were refused as busy
                                            and 102 as conflicts, and no changed copy left
top_ret_both           pass                 100.01 Gb/s and 148.82 Mpps taken without a stall,
                                            all 6,000 frames leave, the model's retained pages
                                            peak at 1,004; context read beats 333M/s, write
                                            beats 309M/s; run alone
top_syn_payload        pass                 3,072 SYNs taken at 120.2 Mpps without a stall; 41
                                            SYN-data alerts written, ALERTS_DROPPED 3,031
                                            (event-driven run)
top_fast_open          pass
top_synack_ack         pass
top_syn_park           pass                 seven holding connections refused, released with
                                            one eviction record of reason 3 each, parked and
                                            retried, all seven placed by the model,
                                            PARKED_DROPS 2; two second-pass segments dropped
                                            as busy (RETAIN_BUSY_DROPS 2), sent again and
                                            taken (cycle-based run)
top_ret_horizon        pass
top_reset_held         pass
top_reasm_evict        pass                 the victim released by its RST before its task
                                            (reason 3), two evictions at the watermark in the
                                            relocation part, the fills of both victims
                                            stripped, no hold refused (Verilator run alone)
top_holder_full        pass                 16,454 segments held and 199 refused with the
                                            holder table full, one eviction record
                                            (event-driven run alone)
top_expiry_busy        pass
top_expiry_late        pass
top_ctx_error          pass
top_synack_repeat      pass
top_clear_expiry       pass
top_load_admit         pass
top_reuse_created      pass
top_ipv6_routing       pass
top_seg_error          pass
top_seg_shrink         pass
top_ret_error          pass
top_seg_ranges         pass
top_seg_copy           pass
top_disabled_policy    pass
top_ring_irq           pass
top_timer_read_error   pass
top_timer_write_error  pass
top_seg_order          fail, known issue    the frame after a dropped earlier frame of its pair,
                                            and a frame reaching past its neighbour into an
                                            earlier frame, sent without an alert; the other
                                            six cases match the model (event-driven run)
top_evict_largest      fail, known issue    the victims of the first two cases as the counts
                                            give; the holder without a slot is evicted with
                                            reason 5 and its frames unsent (3 errors,
                                            cycle-based run)
top_parked_release     pass                 region full after five fill rounds (12 slots
                                            free after the first); seven holders refused,
                                            parked and inserted by their retries; every
                                            target with one table-full and one eviction
                                            record; REFUSED_INSERTS 152 and TABLE_FULL 115,
                                            all placed by the model (cycle-based run)
top_seg_inside         fail, known issue    all seven copies refused as UNCHECKED and dropped,
                                            no conflict alert (event-driven run)
====================== ==================== ===================================================

The tests of the retained copy were run once each, alone, on the working tree
with the retained store connected, and again in the last CI run. Each took 170 s to 370 s of wall time, most of it in the start-up before the
table clear and automaton load (about 18,500 cycles).

3.2.1 Tests of the changed specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below were written from the changed specification (the parked
contexts, the SYN payload rules, the wheel horizon and the segment region's
size and watermark) before the RTL that implements it was in the same tree.
Each needs the RTL change named in the table to pass, and each was run
once, alone or in its group, against the RTL of the tree it was written in,
with the results given. The new tests share one simulation in ``make test``,
the group ``top_suite_d`` of ``dv/top/tests.mk``, and ``top_reasm_attack``
and ``top_holder_full`` run alone because of their preload.

==================== =========================================== ==========================
Test                 RTL change it needs                         Result before it
==================== =========================================== ==========================
top_new_flows        no refused insert at line rate (DR-29)      not run
top_reasm_attack     SEGMENT_CHUNKS and SEGMENT_WATERMARK        not run
top_syn_payload      SYN payload removal, SYN_DATA (DR-28)       fail, 88.2 s
top_fast_open        SYN payload removal, early data drops       fail, 239.8 s
top_synack_ack       SYN-ACK check and ISN retake, SYNACK_DROPS  fail, 135.8 s
top_syn_park         parked contexts and retries (DR-27)         fail, 175.3 s
top_ret_horizon      WHEEL_HORIZON and re-arming (DR-26)         pass, 60.1 s
top_reset_held       none                                        pass, 50.3 s
top_reasm_evict      SEGMENT_CHUNKS and SEGMENT_WATERMARK        fail, 42.4 s
top_holder_full      none                                        not run
==================== =========================================== ==========================

The times are those of the second of two runs of ``make test
GROUP=top_suite_d``, whose first test includes the build. The first run took
1,196.9 s of wall time and 1,761.1 s of processor time for the group, the
second about 780 s of wall time. In both runs the block of the tree
forwarded SYNs and SYN-ACKs with their payloads and scanned them, held data
above the scan point before ESTABLISHED, forwarded SYN-ACKs past the ISN plus
one and kept the first SYN-ACK's ISN, and counted none of SYN_DATA,
SYNACK_DROPS and EARLY_DATA_DROPS, as the specification before the change
has it. In ``top_syn_payload`` the limiter wrote 100 of the 3,072 SYN-data
alerts and ALERTS_DROPPED counted the rest, no write went to the segment
region or the retained store, and ingress stalled 240 cycles.

``top_syn_park`` closed the HBM port until ingress was idle in the first
run, and the block stalled ingress while the port was closed, so the test
now closes the port for a fixed 4,000 cycles. In the second run the block
refused 40 inserts, the model placed the 6 refusals of the holding
connections from their eviction records of reason 5, and ingress stalled
2,863 cycles with the port closed and 3,421 in all. The block kept every
refused connection tracked but did not drop the parked connections'
segments above the scan point (PARKED_DROPS 0), and its eviction records of
the refused holders name one range where the model, which takes the later
held segment as parked, names two.

``top_reasm_evict`` lost 158 frames at the reference cap in the first run,
because it sent each flow's held frames back to back, and now sends the
flows' frames in turn 30 cycles apart. In the second run its only error was
the missing evictions at the watermark, because the block of the tree has
no SEGMENT_CHUNKS, so the first connection was released by its RST with one
eviction record of reason 3. ``top_fast_open`` sent its client's request
with new filler bytes the second time in the first run, which gave a
conflict, and sends the same bytes since. The ``top_ret_horizon`` pass shows
that the block of the tree already releases a span by RETAIN_AGE under a far
longer TIMEOUT_EST.

``top_new_flows``, ``top_reasm_attack`` and ``top_holder_full`` were not run
after their change, because no memory slot of the shared machine came free
in time. Each of them and the group's suite were compiled with the block by
the lint tool (slang), and the stimulus of ``top_reasm_attack`` was run
through the model alone: 12,820 frames, 10,197 of the 10,200 flows placed by
the preload, and 10,280 chunks held at the peak with no eviction placed, in
8 s.

3.2.2 Held-frame order, eviction victims and parked flows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_seg_order``, ``top_evict_largest``, ``top_parked_release`` and
``top_seg_inside`` were written from the rules for the segment store and
parked flows that are being built: a frame compared with every kept frame
below it in its run, drops reaching the lane in sequence order, the victim
chosen by its exact chunk count with as many evictions as the deficit needs,
the held frames of a refused holder read back and sent, a retry without a
place releasing the retained span, and a copy inside a run of three or more
frames held and compared. The reference model follows these rules (section
2.2). Each test was run alone in the event-driven simulator on the block of
the tree, and the Verilator runs were left to the CI script. Each test was
also run once with one of its own expectations changed, in a copy of the
tree, and that check reported the change in ``top_seg_order``,
``top_evict_largest`` and ``top_parked_release``. The changed expectation
of ``top_seg_inside`` (an alert for every copy) agreed with the block,
which raises an unchecked-overlap alert for every copy, so that run
reported 33 errors against the 36 of the unchanged test, the three alert
counts of equal copies no longer among them.

In ``top_seg_order`` the block drops a frame that differs only from the
frame before its dropped neighbour when that neighbour was the later frame
of its pair, and the lane's egress, hits and alerts show no dropped frame
ahead of a kept lower one, so those cases pass on the block of the tree. The order of a dropped frame at the lane is seen at the
ports only through what the lane then scans and sends.

3.3 Review findings
-------------------

The table below names, for each finding of the Hiddenite-DPI Design Review
with a top-level case, the test that shows it and what the test checks.

======== ==================== ================================================================
Finding  Test                 What the test shows
======== ==================== ================================================================
DR-1     top_rejoin,          a second frame in every cycle from the first frame's arrival to
         top_rejoin_span      past the insert, and a late ACK in every cycle (every second one
                              in ``top_rejoin``) from before to past the delete;
                              ``top_rejoin_span`` places each frame against the key-line write
                              on the HBM port and fails unless each sweep has frames on both
                              sides of it
DR-2     top_wb_throttle      pure ACKs sent while the write port is closed for 200 to 600
                              cycles at a time, so they rejoin cells whose write-back waits
                              for it, and the state lines hold the latest context;
                              ``top_slow_writeback`` stretches the memory's answers but leaves
                              the write port open, so its write-backs are accepted at once and
                              it does not show this finding
DR-4     top_expiry_race      flows relocated inside a small region of buckets while the wheel
                              visits and expires their neighbours; every moved flow must still
                              expire once, at its deadline
DR-6     top_expiry_race      a packet of the flow in every cycle from the expiry task's read of
                              the key line to 639 cycles after it; the packet is counted once,
                              either in the live flow or in a new one
DR-7     top_fast_flow,       a flow several times faster than its lane beside line-rate
         top_page_share       traffic, no ingress stall, every other flow unharmed and the
                              flow's loss equal to its drop count; ``top_page_share`` does the
                              same with four 9,000 B flows at 10 Gb/s each
DR-8     top_mem_errors       a failed state-line write after the cell has left, the next two
                              reads of the poisoned line taking the error path, and a failed
                              record read
DR-14    top_jumbo_pages,     9,000 B frames at 100 Gb/s, no ingress stall or loss and the
         top_line_rate        peak of PAGES; ``top_line_rate`` runs the same phase at the full
                              table after its 64 B and IMIX phases
DR-16    top_retransmit       a changed copy below the scan point dropped with a conflict
                              alert after a PAWS discard, an equal copy forwarded, and a changed
                              copy after the acknowledgement forwarded stripped
DR-19    top_syn_flood        connections opened during a flood of 120 Mpps: an entry pushed
                              out before the SYN-ACK is rebuilt from it (scale taken as 14 or
                              0), an answered entry outlives 12 SYNs in its set, and each such
                              connection is inserted at its ACK and scanned; in a set of four
                              answered handshakes one SYN pushes out only the oldest, whose
                              ACK is then untracked
DR-21    top_ret_window,      the span filled to its last page with the acknowledgement point
         top_ret_slide        inside a page, then a resend at the acknowledgement point that
                              must find its copy; ``top_ret_slide`` has a read-back frame move
                              the point up one page; at RETAIN_WINDOW 4, so the entry reuse at
                              256 pages is not simulated
DR-22    top_ret_legit,       timeout resends wholly below the acknowledgement point and
         top_retransmit       keep-alive probes leave stripped, with lengths and checksums
                              checked by Scapy
DR-23    top_ret_stale        never-acknowledged spans fill the store beside benign bulk flows;
                              the benign resends find their copies, a span that finds no page
                              is refused rather than evicting another, and each stale span is
                              released once after RETAIN_AGE
DR-24    top_ret_flood,       context reads keep up with use case 1 while compared
         top_line_rate        retransmissions flood the store; ``top_line_rate`` fails its TCP
                              phase on any read other than a context read
DR-25    top_reload_race,     the first half of a literal in every eighth cycle after the wheel's
         top_reload_wrap      read of a record with an older load number; the second half must
                              hit, and 257 loads must not let an idle flow resume its old state
DR-26    top_ret_horizon      a span released by RETAIN_AGE of 32 ticks while TIMEOUT_EST is
                              0.31 s, and UDP flows re-armed across four horizons that expire
                              within one tick of their deadline; the close burst and the move
                              of a flow whose tick is backlogged are left to the unit tests
DR-27    top_syn_park         refused inserts forced by a closed HBM port during a flood into
                              the parked contexts' sets; every parked connection ends tracked
                              and scanned, and a refused holding connection frees its frames
                              with one eviction record and drops a segment while parked
DR-28    top_syn_payload,     one-byte SYN payloads at line rate leave removed, with no write
         top_fast_open,       to the segment region or retained store and no event but the
         top_synack_ack       rate-limited alerts; a Fast Open payload is scanned when sent
                              again; SYN-ACKs past the ISN plus one are dropped with an alert
DR-29    top_new_flows        a new flow in every 64 B frame at 100 Gb/s with no refused
                              insert, with the HBM write beats and the timer region's share
======== ==================== ================================================================

The corner cases of the requirements are run by the top-level tests in the
table below.

======================================== ======================================================
Corner case                              Test and what it shows
======================================== ======================================================
a packet arrives in the cycle its        ``top_corners`` (gaps of 0 to 119 cycles behind the
flow's last reference drops              frame before), ``top_rejoin`` and ``top_rejoin_span``
                                         (every cycle of the insert and the delete)
a second packet while the first still    ``top_corners`` (a context read of 350 to 400 ns),
waits on memory                          ``top_slow_writeback`` (HBM latency of 2 to 3 us)
two keys on one slot with equal CRC      ``top_corners`` (the generated pair of
                                         ``top_collide.txt``, equal crc32 and so equal
                                         bucket1, told apart by the full-key compare)
a segment fills a hole and overlaps      ``top_reasm_directed`` (its first case, a fill over
both neighbours                          the bytes below the scan point and a held frame)
reset under traffic with segments held   ``top_reset_held`` (held and read-back segments of
                                         16 connections), ``top_reset`` (plain traffic)
======================================== ======================================================

3.4 Simulators
--------------

Each test runs once in ``make test``. The unit tests and self-tests run in
the event-driven simulator, where the 91 of them took 8.6 minutes of
processor time in all, none over 51 s, against 54 minutes in Verilator, most
of it in the builds (23 s of Verilator and 32 s of the C++ compiler for
``cmgr_rules``). Line and branch coverage are measured over the top-level
runs in the cycle-based simulator (section 4), and no unit test gives any.

The top-level tests run in Verilator. The block is built once per ``make``
call as a library, with the engine compiled once as a hierarchical block
(Hiddenite-DPI Architecture, section 2), and every selected top-level test
is compiled with it into one suite binary of ``tb_top_suite``. Each test is
a run of that binary of its own, which chooses the test when it starts
(``+suite_test``), so every test starts alone from its own seed and random
state, with assertions on. A run takes one core and about 80 MB, so these
runs need no memory slot and fill every core.

The six tests that bind the fingerprint preload into the harness
(``top_line_rate``, ``top_syn_flood``, ``top_ret_flood``, ``top_ret_both``,
``top_reasm_attack`` and ``top_holder_full``) force the pins of RAM macros
inside the block, which the prebuilt library hides. They run in the
event-driven simulator, each a whole-block run in a memory slot, as before.
A preload that reaches a prebuilt block is not built. With ``SIM=`` naming
the event-driven simulator, every top-level test runs there again and the
groups of section 3.4.1 share their simulations.

In Verilator the harness turns assertions off at time 0 and on at the first
clock edge, which finds the block in reset. The separately compiled block
and engine evaluate once at time 0 with their clock and reset inputs at
their random start values, and an engine's checker saw a clock edge out of
reset there that the block never gets.

Verilator runs a model of the rows of each tiled RAM array in place of its
macro tiles (``hd_ram_array``), because it evaluates every tile at each clock
edge and the large tables hold about 20,000 of them. The model keeps each
row's macro words and the read data that the row's macros hold, and it acts
at the array's ports as the tiles do. The event-driven simulator, slang,
synthesis and the proofs read the tiles, and the unit tests of the RAM
wrappers run them in the event-driven simulator. Verilator's lint reads the
model, so the tiles are linted by slang alone.

The table below gives every top-level run of one ``make lint test elab`` on
the tree, with 8 cores shared with other work at a load average of 12 to 20,
and the event-driven runs in one memory slot. The wall times are about
twice the processor times because of that load. Each Verilator run is one
process of the suite binary on one core.

==================== ============ ========= ============ ====================
Test                 Simulator    Wall, s   Processor, s Result
==================== ============ ========= ============ ====================
top_reload_wrap      Verilator    1399.3    673.9        pass
top_rejoin_span      Verilator    1093.6    598.8        pass
top_page_share       Verilator    554.0     268.9        pass
top_rejoin           Verilator    494.2     265.8        pass
top_corners          Verilator    561.8     233.0        pass
top_jumbo_pages      Verilator    461.0     227.8        pass
top_slow_writeback   Verilator    375.1     213.1        pass
top_expiry_race      Verilator    361.0     201.3        pass
top_reset            Verilator    295.4     173.4        pass
top_ret_stale        Verilator    294.5     160.8        pass
top_new_flows        Verilator    258.8     136.2        pass
top_fast_flow        Verilator    257.8     124.1        pass
top_wb_throttle      Verilator    245.7     113.0        pass
top_reload_race      Verilator    260.5     111.7        pass
top_reasm_fill       Verilator    193.8     101.8        pass
top_ret_horizon      Verilator    115.2     100.4        pass
top_reasm_evict      Verilator    118.5     100.3        known issue, fails
top_accounting       Verilator    223.0     98.9         pass
top_ret_window       Verilator    197.4     89.6         pass
top_ret_slide        Verilator    168.9     86.6         pass
top_reset_held       Verilator    99.7      83.1         pass
top_random           Verilator    170.1     75.0         pass
top_ret_legit        Verilator    143.6     70.3         pass
top_split            Verilator    147.8     64.0         pass
top_mem_errors       Verilator    129.5     60.3         pass
top_reasm_cut        Verilator    100.6     59.2         pass
top_reasm_directed   Verilator    131.0     57.5         pass
top_syn_park         Verilator    97.1      56.5         known issue, fails
top_ret_forged       Verilator    155.9     56.1         pass
top_retransmit       Verilator    129.9     53.9         pass
top_rst_ahead        Verilator    109.7     51.3         pass
top_malformed_policy Verilator    129.3     48.7         pass
top_syn_payload      Verilator    87.8      48.1         known issue, fails
top_reload           Verilator    105.4     46.8         pass
top_smoke            Verilator    86.0      41.5         pass
top_fast_open        Verilator    94.8      38.7         pass
top_malformed        Verilator    97.3      37.4         pass
top_synack_ack       Verilator    89.2      36.9         pass
top_reset_access     Verilator    15.2      6.9          pass
top_reasm_attack     event-driven 779.0     634.9        known issue, fails
top_holder_full      event-driven 568.1     464.9        known issue, fails
top_syn_flood        event-driven 388.9     406.5        pass
top_line_rate        event-driven 528.4     314.5        pass
top_ret_both         event-driven 247.9     220.2        pass
top_ret_flood        event-driven 166.9     211.1        pass
==================== ============ ========= ============ ====================

A run of the whole block took up to 5.2 GB, ``top_line_rate`` with its
preload of 2^20 flows 6.5 GB, and a unit test under 0.7 GB (``ftab_fill``),
as peak resident sizes. The memory available when make starts, less 3 GB for
the unit tests and lint, is divided into slots of 6 GB, so a 23 GB machine
has three. A whole-block run takes one slot, or the number that its test sets
in ``<test>_SLOTS`` (two for ``top_line_rate``). A run that finds no free
slot hands its make job back while it waits, so unit tests and lint use the
cores meanwhile, and waiting runs take free slots in the order of
``TOP_TESTS`` in ``dv/top/tests.mk``, where a group of tests takes the place
of its first test (section 3.4.1). A running whole-block run holds two make jobs,
because the simulator keeps two threads busy (``top_smoke`` used 195% of a
core). The wait for a slot is written to the run's log and is not counted in
its wall time.

The arrays of the RAM macro models take about a third of the memory of a
whole-block run and half of its first cycles. ``top_smoke`` stopped at 5 us
(about 2,100 cycles) took 76 s and 4.23 GB, and 41 s and 2.61 GB with the
arrays removed. No cheaper form of the models that keeps their pins'
behaviour was found, so they are unchanged. The forms tried and their
figures are listed with the tools (``tools``).

The last ``make lint test elab`` was run once on this tree, with 8 cores
shared with other work and one memory slot for the event-driven runs. The
block's build and the suite binary took 24.6 minutes of wall time and 46.6
processor minutes of it, ahead of every Verilator run, at a load average of
12 to 20. On a quiet machine the block alone took 268 s and 832 processor
seconds (``tools``). The figures of the steps are given in the table below.

============================== ========== ===============
Step                           Wall time  Processor time
============================== ========== ===============
``make lint test elab``        54.0 min   185.1 min
``make mutants``               not run    not run
``make formal``                not run    not run
============================== ========== ===============

The run counted 202 passed runs and no failure, and 5 runs of known issues
failed. ``.ci/run`` was not run, and no run pinned to two cores was made.
Half the processor time above, about 93 minutes, is the estimate for a
two-core run of ``make lint test elab``. The load of the shared machine
raised the processor time of the builds (46.6 minutes for the block and the
suite, against about 30 on a quiet machine), which would lower it, and the
block's verilation on one thread and the event-driven runs, which hold both
cores, would raise it. With ``make mutants`` and ``make formal`` the script
would come near or above the aim of 100 minutes. The six event-driven
whole-block runs took 2,679 s of wall time between
them, and on two cores each holds both cores while it runs.

The run's wall time was set by one chain, the block's build and the suite
binary followed by ``top_reload_wrap`` (1,399 s of wall time and 674
processor seconds), the longest Verilator run. On a quiet 8-core machine
that chain would take about 5 minutes for the block, 3 for the suite and 11
for the test, about 19 minutes, so the aim of 30 minutes for the whole
script is within reach there but was not shown.

Every whole-block run has a fixed cost. The simulator compiles the block and
the testbench in 13 to 20 s, and the first 6,000 cycles of a run take 65 to
100 s, after which an idle block runs at about 500 to 1,500 cycles per
second. A run that waited 8,000 idle cycles before its table clear showed
the same curve, so the cost is the simulator's start and not the clear. A
test with a few thousand cycles of traffic therefore takes 90 to 120 s, and
only the cycles beyond that can be cut in the testbench.

The cuts made to the top-level tests are listed in the table below, with
the seconds of the last CI run (three whole-block runs at once on 8 cores)
and of a single ``make test T=<test>`` after the cut, on the same machine
shared with other work. ``top_line_rate`` and ``top_slow_writeback`` were
run with the simulator command of ``make test`` and a probe that prints the
cycle count, and their peak memory was read from ``/usr/bin/time -v``. The
two figures differ by the machine's load as well as by the cut. The later runs met a load average of 9 to 15 on the 8
cores, which accounts for the longer times of ``top_rejoin_span`` and
``top_syn_flood``. The cycles removed do not depend on the load: a quiet
period of ``settle`` is waited twice per call, so ``top_fast_flow`` and
``top_page_share`` lose 36,000 cycles each (``top_fast_flow`` ran about
62,000 after the cut), and ``top_line_rate`` about 73,000 of the start-up.

==================== ========= ========= ==================================================
Test                 Before, s After, s  Cut
==================== ========= ========= ==================================================
top_line_rate        640.1     505.6     table cleared at 2^10 and preloaded in 128 cycles,
                                         in place of a clear of 2^15 rows and a preload of
                                         one row per cycle, with 2^20 flows, not 2^17
top_syn_flood        558.7     928.7     the same start-up, with 100,000 flows, not
                                         20,000, and the flood unchanged
top_slow_writeback   268.9     162.6     gaps of up to 800 cycles instead of 2,500, with
                                         the count below; quiet period 3,000 cycles
top_fast_flow        220.6     137.9     quiet period 2,000 cycles instead of 20,000
top_page_share       221.4     239.7     quiet period 2,000 cycles instead of 20,000
top_wb_throttle      169.9     146.6     quiet periods 1,000 and 2,000 cycles instead of
                                         3,000 and 5,000
top_rejoin           240.0     178.2     quiet period
top_rejoin_span      330.4     794.4     quiet period
top_reset            330.0     336.5     quiet period
top_corners          211.4     186.1     quiet period
top_random           146.7     129.4     quiet period
top_rst_ahead        139.5     128.2     quiet period
top_malformed_policy 124.7     129.1     quiet period
top_mem_errors       120.7     124.5     quiet period
top_reload           118.9     105.2     quiet period
top_smoke            111.8     101.9     quiet period
top_malformed        91.1      98.3      quiet period
==================== ========= ========= ==================================================

In every other test of the table only the quiet period of ``settle`` was
shortened, from 2,000 to 4,000 cycles to 1,000, which saves 2,000 to 6,000
cycles per call. The quiet period follows STATUS.DRAINED and an empty frame
store, so it only has to cover ring writes and the memory models' answers.

``top_slow_writeback`` now counts the frames that arrive while a write to
one of their flow's candidate records is open on the HBM port, and fails
below 20. At gaps of up to 2,500 cycles 21 of its 240 frames did so, in
352,000 cycles, and at gaps of up to 800 cycles 59 of 240 did so, in about
122,000 cycles.

The other run lengths were kept, because they are set by what the tests
check. ``top_rejoin``, ``top_rejoin_span`` and ``top_corners`` sweep every
cycle of the window they target, one frame pair at a time in an idle block.
``top_reset`` runs the whole start-up sequence, with its table clear, after
each of its three resets. ``top_reload_wrap`` needs 257 loads and two
sweeps of 4,097 ticks. ``top_syn_flood`` sends 12 SYNs into each of the
8,192 half-open sets for three turnovers of four ways, about 350,000 cycles
at line rate. ``top_line_rate`` keeps its four phases of 8,000, 3,000, 150
and 6,000 frames, so that the outstanding reads and the pages in use settle
in each phase, and it bounds the CI run from below. Halving the rounds of
``top_page_share`` still dropped fast-flow frames at the page share (48 of
80), but its processor time did not fall (299 s against 277 s, on a loaded
machine), because most of its run is not in the rounds.

3.4.1 Shared simulations
~~~~~~~~~~~~~~~~~~~~~~~~

The groups below apply when the top-level tests run in the event-driven
simulator (``SIM=`` naming it). In ``make test`` they run in Verilator, where
every test is a run of its own from the suite binary (section 3.4) and
starts from the random state.

A second test in the same run of the simulator does not pay its start
again. The body of ``top_smoke`` run three times in one simulation, with a
reset and new rings between the runs, took 146 s to its first result, build
included, then 33 s and 13 s for the next two, about 22,000 cycles each,
beside three other whole-block runs (``tools``). ``make test`` therefore
runs 17 of the top-level tests that pass in two groups, ``top_suite_a`` and
``top_suite_c`` in ``dv/top/tests.mk``, and each group is one simulation of
``tb_top_suite``. The suite holds one harness, and
every test module of the group is instantiated under it, where the test's
name ``h`` finds the suite's harness by upward name resolution (IEEE
1800-2017 23.8). A test module names its harness parameters through
``HD_TOP_HARNESS`` and starts through ``HD_TOP_RUN``, which alone give it
its own harness and ``initial run()``, and in a suite give the suite its
parameters and leave the start to it.

The suite runs the tests of its group one after another. Before each test
the harness holds the block and the memory and stream models in reset and
clears the HBM and host memory contents, planted errors, frame queues,
knobs, counters and watchdog, and takes the watchdog limit and table size
from the test's own harness parameters. The test then starts as it does
alone, with its own reset of the block and its own start-up sequence, and
its random draws restart from its seed. The reference model, scoreboard,
rings and variables of a test are its own, and its model, scoreboard and
automaton are dropped when it ends. The cycle count runs on from the
previous test, so a watcher that an earlier test left armed never meets the
cycle it waits for. ``top_reload_race``, whose watcher of timer reads stays
armed, ends its group all the same.

Note that every test after the first of its group starts from the state that
the previous test left in the block, plus a reset, and not from a random
state. Registers without a reset and the RAM macros keep the values of the
previous test. The tests that start from the random state are the first of
each group (``top_reasm_directed`` and ``top_reset``), the tests that run
alone in ``make test`` and every test run by ``make test T=<test>``, which
always runs its tests alone. The tests that run alone in
the simulator are ``top_line_rate``,
``top_syn_flood``, ``top_ret_flood`` and ``top_ret_both``, which bind the
fingerprint preload into the harness, the four tests with a known issue, and
``top_reload_wrap``, ``top_ret_window``,
``top_slow_writeback``, ``top_rejoin``, ``top_jumbo_pages``,
``top_ret_slide``, ``top_wb_throttle``, ``top_retransmit``,
and ``top_mem_errors``, whose group was
not run through (below).

Each test keeps its own log, result file and line. The group's log is split
at the suite's start line of each test, and the test's wall time runs from
its start to the next test's, the first test's from the start of the group.
A test passes only if its own last RESULT line is a pass and its part of the
log holds no error line of the simulator. A test that the run never reached,
because an earlier test hit the watchdog, a fatal error or the time-out,
fails. A non-zero exit of the simulator that no error line places fails the
test that ran last, or every test of the group when the run reached its end.
``make test GROUP=<group>`` runs one group.

Each group was run once by ``make test GROUP=<group>``, one group to a
memory slot, with the machine at a load average of 13 to 17 on 8 cores. The
runs are listed in the table below, with the peak resident size sampled
every 3 s. The run of ``top_suite_a`` was made before the models of finished
tests were dropped. In the first run of ``top_suite_c``, ``top_reasm_fill``
failed only because tshark was not installed, and the second run had
``top_reasm_directed`` as its second test, which then moved back to
``top_suite_a``.

============================ ===== ========= ============== =========== ===========
Run                          Tests Wall, s   Processor, s   Peak, GB    Result
============================ ===== ========= ============== =========== ===========
``top_suite_a``              11    1,626.7   2,310.9        7.09        all passed
``top_suite_c``, first run   6     647.2     954.5          not sampled 5 passed
``top_suite_c``, second run  7     1,095.8   1,247.8        6.05        all passed
============================ ===== ========= ============== =========== ===========

Within a group the first test took 124 s (``top_reset_access``) to 430 s
(``top_reset``), build included, and a later test 14 s
(``top_malformed_policy``) to 688 s (``top_rejoin_span``), so a short test
costs a tenth of its run alone. For comparison, ``top_smoke`` alone took
109.3 s and 215.7 s of processor time on the same day, and
``top_reset_access`` alone 153.0 s and 223.7 s.

A third group, of the twelve tests listed above as running alone from
``top_smoke`` on, passed ``top_smoke`` in 208.9 s. During
``top_reload_wrap`` the run's resident size fell from 4.9 GB to 1.6 GB and
stayed there on one core for 7 minutes, as in the simulator's restart at a
slower level (``tools``), and the run was stopped after 975.7 s of that
test, which took 450.3 s alone in another run. No restart message was seen
before the stop. That group is therefore not registered, and its tests run
alone.

A group's peak of 6 to 7.1 GB lies above the 6 GB of a memory slot, so three
groups or long runs at once take about 20 GB of the 23 GB machine. The
processor time of a whole ``make test`` with the groups was not measured.

3.4.2 Processor time of the checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were measured to cut the processor time of ``.ci/run``
without dropping a check. They were taken on the shared 8-core machine at a
load average of 15 to 31, with the part built at three make jobs, and they
compare only with each other. At that load the event-driven runs took about
twice the processor time of the table in section 3.4 (``top_holder_full``
907.8 s against 464.9 s).

The six longest cycle-based runs were sampled at 499 Hz for 120 s from 30 s
after their start, on the suite binary of ``make
build/test/verilator/hd_top.part`` run with the plusargs of ``make test``.
Their shares of the samples are given in the table below. The remainder
holds the C library, the simulator's runtime and the calls into the
engine's library.

==================== ========= ========= ======================= ============
Run                  Block, %  Engine, % Testbench and model, %  Remainder, %
==================== ========= ========= ======================= ============
top_reload_wrap      72.1      17.4      3.7                     7.0
top_rejoin_span      72.0      17.6      3.9                     6.7
top_page_share       70.0      17.6      4.0                     8.4
top_rejoin           72.1      16.8      3.9                     6.9
top_corners          72.4      17.1      3.9                     6.4
top_jumbo_pages      71.8      17.2      3.8                     6.9
==================== ========= ========= ======================= ============

The testbench and the reference model hold about 4% of these runs, so
their time is the block's evaluation and nothing in the testbench was
changed for them. In the event-driven simulator the check after the traffic
of ``top_holder_full`` took 49 s of wall time. Most of it went to the
segment store model, which summed the chunks of every flow of the model at
each held frame, the 16,584 preloaded flows for each of 16,454 held frames.
The model now keeps each flow's count and their sum as the counts change,
and its victim check passes over flows that never held as many chunks as
the victim. The runs of ``make test T=<test>`` before and after are given
in the table below. ``top_holder_full`` printed the same lines before and
after, times aside.

==================== ================== ================== =====================================
Run                  Before, s          After, s           Note
==================== ================== ================== =====================================
top_holder_full      907.8 processor,   791.0 processor,   check after the traffic 49 s, then
                     494.5 wall         417.9 wall         4 s
top_reasm_attack     not measured       2,566.9 processor, 1,236 errors, see below
                                        2,213.7 wall
==================== ================== ================== =====================================

The run of ``top_reasm_attack`` on the tree before the change was stopped
after 13.6 minutes to free its memory slot, once the simulator had restarted
at a slower level, so it has no figure here. After the change the test
failed with 1,236 errors, where its known issue names 1,204. The block's
own counters differed as well (HELD_DROPS 1,508 against the 1,514 of the
known issue), and the block's RTL has changed since that issue was written,
so the run does not show whether the model's change moved the count. Both
changes to the model leave every value it computes as it was, and the
model's self-test passed. Whether the count of this test is unchanged
remains open until both trees are run.

The coverage counters were measured with ``make COVERAGE=1
build/test/verilator/hd_top.part T='top_smoke top_reset'``, once on the
tree before the change and once with the checkers and the RAM macro models
built without counters (section 4.2). The runs are the suite binary of
that build with the plusargs of ``make test``, and the coverage figures
those of ``make coverage T=top_smoke``. The figures are given in the table
below, with the runs of the same tests without counters from the
suite binary of ``make build/test/verilator/hd_top.part`` on ten tests.

====================================== ============ =============== ===============
Step                                   No counters  Before          After
====================================== ============ =============== ===============
block's part, wall time to its library 1,135 s      1,666 s         1,090 s
part and suite, processor time         not measured 3,049.9 s       2,490.7 s
part and suite, wall time              not measured 1,854.3 s       1,231.3 s
counters in the block, engine aside    none         259,436         112,826
C++ of the block, engine aside         203 MB       358 MB          263 MB
``top_smoke``, processor time          52.2 s       77.9 s          50.8 s
``top_reset``, processor time          235.6 s      375.3 s         246.2 s
``top_smoke``, lines                   none         7,949 of 10,252 7,949 of 10,252
``top_smoke``, branches                none         2,854 of 4,319  2,854 of 4,319
====================================== ============ =============== ===============

The change took out 146,610 of the counters, 57% of them, most of them in
the models of the RAM macros, which have a set for each of the thousands of
tiles and whose counts the report took out anyway. The report of
``top_smoke`` gave the same lines and branches for every unit and the same
count for every cover point before and after. With the counters as now
built, a run took 3% less to 5% more processor time than without them, where
it took 49% to 59% more before. Every build of the table started from an
empty compiler cache, as in CI. The build after the change met a load
average of about 14 and the one before it 25 to 31, which accounts for part
of the drop in processor time.

The fast code of the part is compiled at -O1 and the code that runs once at
-O0. A build at -O2 for the fast code (``make COVERAGE=1
SIM_VERILATOR_PART_MAKE='OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2'
build/test/verilator/hd_top.part``) was stopped after 24 minutes, when 3 of
its 262 files had each taken more than 7 processor minutes and were still
compiling. One of them, ``Vhd_top___024root__5.cpp`` (0.77 MB), then took
20.6 s of user time at -O1 and 410.3 s at -O2, compiled alone with the
same flags. The build levels therefore stay as they were, and the effect of
-O2 on the runs was not measured.

The runs of the event-driven simulator lead ``RUN_FIRST`` in
``dv/top/tests.mk``, so that they take the memory slots in the order
``top_line_rate``, ``top_reasm_attack``, ``top_syn_flood``,
``top_holder_full``, ``top_ret_both`` and ``top_ret_flood``.
``top_line_rate`` takes two slots and, ranked behind another run, held back
every later run while it waited for two. With three slots and the
processor times of section 3.4, the six would end after about 930 s of
their own time in this order, against about 990 s in the order before.
That is an estimate from those figures, not a measured run.

The time limits of the proofs and the mutants were not changed, because no
run of ``make formal`` or ``make mutants`` was measured here. Neither
``.ci/run`` nor the whole suite was run, and no run was pinned to two
cores. The estimate of the CI time from these figures is given in the
Hiddenite-DPI Known Issues, section 5.

3.5 Segment store unit tests
----------------------------

The segment store is tested alone as well as at the top level, because the
top level can't reach most of its limits in simulation time. Its testbench plays the 20 sequencers, the frame store, HBM (reads
answered out of order after 20 to 120 cycles, ready 75% of cycles) and the
flow table. Its reference model keeps each flow's runs as ordered lists of
frames by the rules of the specification, and predicts every hold outcome,
every delivery with its skip count, every skipped range and every eviction
event. It also predicts the answer to every advance, CONFLICT when a byte of
the in-order segment differs from a held frame that starts below its end, and
the number of held frames compared, which the testbench counts at the
comparison's outcome inside the store. The segment's own frame is placed in
the frame store model for the advance and freed after the answer. A segment
answered CONFLICT is sent again unchanged and must then be answered RUN. The
model delivers a run as the store does: up to two frames of the run are kept
back, each next frame is compared with the last kept frame and then with
the kept frame before it where that one reaches further or the last was
dropped, and of a differing pair the later-arrived frame (by hold order) is
dropped. Frames are expected in sequence order, a dropped one with its drop
bit after every kept frame below it. A kept frame that starts above the scan
point must be preceded by the skipped range up to it. The number of pairs compared is checked against
the count inside the store. Every
stream byte must be scanned once and in order or lie in an announced range,
every frame must come back byte for byte, and at the end every chunk and page
must be free. Every other flow starts within 8,000 bytes of the 2^32 wrap, and
the time starts 150,000 ns below 2^40, so the 40-bit arrival times of the
frame records wrap during a test and every read-back descriptor must carry the
hold's full time. SHARE and TABLE are accepted only where the model's own
count of free chunks, queued copies or holders allows them. The flow table model
checks that a task by slot on offer is neither changed nor withdrawn before
it is taken. The tests are
listed in the table below.

==================== ==========================================================================
Test                 Stimulus and checks
==================== ==========================================================================
seg_reverse          8 flows, both directions, segments in reverse order
seg_random           8 flows, segments in random order, holes past the limit retried
seg_holes            nine disjoint holds per flow, the ninth answered HOLES, then filled
seg_bytes            one flow held past 1 MB, BYTES answered, then read back in order
seg_watermark        24 flows in a 512-chunk region with the watermark at 200 chunks,
                     at least one eviction, victim within one class of the largest
seg_evict12          80 flows in a 4,096-chunk region with the watermark at 3,800, 12
                     evictions at once, one event each with the model's ranges
seg_table            80 flows and 64 holders, holders under 64 chunks, TABLE answered
seg_errors           a poisoned HBM line in about one held frame in five, each such
                     frame comes back as a skipped range
seg_reset            reset with segments held, a hold in the first cycle after reset,
                     then new flows
seg_overlap          holds in front of, behind and inside runs, a join of two runs, a
                     hold in front of two runs that joins them, and a segment across
                     three runs (UNCHECKED)
seg_compare1         4 flows, one held frame of 100 B above the scan point at 1000, then a
                     segment from 1000 over it, changed inside it in every other flow
seg_compare3         as seg_compare1 with 6 flows and three held frames at 1100, 1200 and
                     1300, the changed byte in a different frame per flow
seg_compare64        as seg_compare1 with 2 flows and 64 held frames in one run
seg_compare12        12 flows on 12 engines with 8 held frames each, their segments sent
                     together, at least 12 comparisons waiting at once
seg_pair             4 flows, two held frames overlapping by 100 B, the later-arrived one
                     changed in every other flow and expected back with its drop bit set
seg_pair_run         16 flows, a run of five overlapping frames with one placed in front,
                     a second run of two frames held in either order and two runs of the
                     other direction released at the end, the copies changed by the bits
                     of the flow index, 42 frames dropped
seg_pair_reset       as seg_pair_run, reset while two held frames are compared, then
                     traffic on new flows
seg_compare_reset    12 flows with 16 held frames each, reset while a frame is compared,
                     then traffic on new flows
seg_release          8 flows holding runs in both directions, every other one first
                     released by its lane under another flow ID (DONE without a holder,
                     no event, no delivery, the runs kept), then every flow released by
                     its lane with its frames delivered and one event of reason 3
seg_attack           24 flows with the attack shapes of use case 3, one in three each:
                     nine holes (the ninth answered HOLES), a held pair that differs at
                     150 with an in-order segment over both that differs at 130 (one
                     CONFLICT and one held frame dropped per flow), and a hold at 1050
                     of 400 B over runs at 1000, 1200 and 1400 (UNCHECKED); every
                     fourth flow's sequence numbers wrap 149 bytes into the stream
seg_region           32 flows with SEGMENT_CHUNKS at 1,024 of 4,096 chunks built and the
                     watermark at 400, at least one eviction, no HBM access past the
                     region
seg_burst            40 flows on all 20 engines, holds sent back to back without pacing,
                     every outcome within 59 cycles of its request, SHARE answered and
                     HELD_DROPS counted once for every refused hold
seg_order_before     12 flows, held frames [200, 400), [300, 500) and [350, 450) read back
                     in that order, the middle one held last; the third differs from the
                     middle one, which arrived later and is dropped, and is then compared
                     with the first: dropped by it when the first arrived first, both
                     others dropped when the third arrived first; and in a third of the
                     flows [200, 500), [250, 300), then [400, 450) changed, which
                     overlaps only the first and is dropped by it
seg_order_drop       8 flows, held frames [200, 400) or [200, 500), [300, 500) or
                     [300, 400) changed at 350, and [450, 600), held in that order: the
                     middle one is dropped and must reach the lane after the first and
                     before the third
seg_order_wrap       8 flows, a second held frame that overlaps the first with a changed
                     byte, held 2^39 ns and 12,345 ns after it, behind it or in front of
                     it: the second is dropped as the later arrival
seg_order_many       as seg_order_drop with 60 flows on all 20 engines: 11 read-back
                     slots wide at once, and a slot waiting to turn wide
seg_run_limit        1 flow, one run of exactly 1 MB from 1 above a hole at 0 (its last
                     frame one byte at 2^20 - 1 into the run, its sequence numbers across
                     the 2^32 wrap), then a byte past it answered BYTES, then the hole
                     filled: the whole run read back in order
seg_order_random     32 flows on 8 engines, one run a flow of 3 to 12 held frames of 1 to
                     300 B, each placed in front of the run or behind its last frame's
                     start so that arrival and sequence order differ at random, about one
                     in three changed at a random byte: every comparison, drop and
                     delivery as the model decides (changed bytes that the rules keep
                     are scanned, so the stream check is off)
==================== ==========================================================================

3.6 Retained-copy unit tests of the engine
------------------------------------------

The engine's testbench answers its retained-store requests from a scripted
store that keeps the retained bytes by sequence number and decides each
answer by the store's rules, unless a test forces the next one. Every request
is checked against the model's, with its span and frame bytes, no cell may
have two requests open, and the frame must still be held at each answer. The
segment store is scripted in the same way. The tests are listed in the table
below.

==================== ==========================================================================
Test                 Stimulus and checks
==================== ==========================================================================
engine_ret_classes   each byte class of a segment below the scan point, a read error and a
                     busy store
engine_ret_ack       acknowledgements that move, that lie ahead of the scan point and that
                     come with a dropped segment
engine_ret_window    RETAIN_WINDOW of 2 pages, a refused and a full append, read-back frames
                     that slide the point or go unretained
engine_ret_wrap      sequence numbers, pages and the acknowledgement point across 2^32
engine_ret_teardown  RST, FIN and expiry releases, and RETAIN_AGE on both directions
engine_ret_hold      in-order segments of a holding flow refused for RETAIN_WINDOW and FULL
                     (no advance sent, held frames kept), and conflicts after an append
                     that stayed in its page, crossed into a new one, or opened the span
engine_ret_syn       a Fast Open SYN whose payload leaves stripped and unscanned, the resend
                     of those bytes after the handshake scanned and retained in order, and
                     repeated SYNs with payload stripped at and away from the ISN
engine_syn_data      SYN and SYN-ACK payloads under each POLICY.SYN_DATA_VERDICT, dropped
                     frames changing no state, SYN_DATA and one alert per frame
engine_synack_ack    SYN-ACKs that acknowledge a SYN payload or more, or less than the ISN
                     plus one, in SYN_SENT and SYN_RCVD (dropped with an alert, counted),
                     then SYN-ACKs at the ISN plus one, where a later one with another ISN
                     or scale, or after responder bytes, sets the responder's ISN, scan
                     point and scales again
engine_early_drop    data and a bare FIN above the scan point in SYN_SENT and SYN_RCVD
                     (dropped, counted, no hold request), then held once ESTABLISHED
engine_parked_drop   a parked context from the half-open table: segments above its scan
                     point dropped and counted without a hold request, in-order data
                     scanned and appended
engine_ret_fin       acknowledgements up to a FIN that follows data in its own segment and
                     in a segment of its own, the retainer checked free and the distance 1,
                     and RETAIN_AGE of a span that ends in a FIN
engine_ret_rate      16 flows of 64 B frames with payload in one and in both directions,
                     every ready high and fixed store delays, at least 0.0175 frames per
                     cycle on the engine (Hiddenite-DPI Architecture, section 7.1)
engine_ret_undo      conflicts after an append that crossed into two new pages, then an
                     equal and a changed retransmission of the span's bytes (compared, the
                     changed one dropped), and a give-back answered with an empty span
                     (the next retransmission stripped)
==================== ==========================================================================

3.7 Timer wheel unit tests
--------------------------

The wheel's testbench plays the flow table, the engines, the retained store
and HBM (reads answered out of order after 4 to 40 cycles, requests taken in
80% of cycles). It keeps each flow's record in a line model, sends the slot
notices of inserts, moves and deletes, and checks every task, flow-end record,
span release and load floor against its own flow model. The testbench
writes each key line with the wheel's stamp and sends that stamp in the
notice. A flow is due at the latest of its deadline, the end of the
1,024 ns unit in which its insert notice was taken plus its timeout, one tick
after its move, and,
after a FIN that shortened its timeout, the visit its entry was placed for.
An expiry task is due within one tick and 3,000 ns of that time, and its
record within a further 2,000 ns. The rate and burst tests are listed in the
table below.

==================== ==========================================================================
Test                 Stimulus and checks
==================== ==========================================================================
age_notice_rate      1,500 insert notices of ESTABLISHED flows, one every three cycles, with
                     TIMEOUT_CLOSING above the 22 ticks of the burst; the notices must be
                     taken at 0.35 per busy cycle or more, the timer port must write no
                     timer field and at most one block line per seven new flows (206
                     lines, 0.137 per flow), and the 1,500 flows, which then expire within
                     22 ticks of each other, must keep the expiry limits
age_visit_burst      the same stimulus with TIMEOUT_CLOSING 12 (six ticks), which must not
                     bring the ESTABLISHED flows back before their own timeout or the
                     horizon
age_close_burst      3,000 ESTABLISHED flows, one opened every 11 cycles and closed 32 flows
                     later, with both timeouts past the wheel and WHEEL_HORIZON 16; the
                     entries in the wheel must stay below the open flows, the closes of the
                     last 19 ticks and 80 in flight, and none may be left one horizon after
                     the last close
age_tick_burst       1,500 UDP flows with one common last time, whose first visits place
                     them all in one tick; their records are allowed three cycles per flow
                     beyond the limits, and 40 of them, moved while that tick is read, must
                     keep the same limits from one tick after their move
==================== ==========================================================================

3.8 Memory master arbiter test
------------------------------

The write issue, read delivery and write response picks of ``hd_mem`` use
``hd_mem_pick``, a round-robin arbiter that returns the data of the granted
requester with the grant. The unit test ``mem_pick`` runs it beside
``hd_arb_rr`` on the same requests for 20,000 cycles in each of five sizes
(1, 5, 100 and 128 requesters, the last with 34 and 62 bits of data).
Requests are held until granted or redrawn at a density that sweeps from
none to all, and an advance follows three grants in four. The two arbiters
must agree on the grant, its index and its valid in every cycle, and the
data must be that of the granted requester. Each size must take at least
5,000 grants. Two faults planted in copies of the arbiter, a tree that
prefers the higher requester and a data select that ignores the pointer,
each failed the test.

The changed ``hd_mem_wrsp`` was proved equal to its previous form from reset
by the equivalence checker. The same check gave no answer within 600 s for
``hd_mem_wq`` and ``hd_mem_rd``, so their cycle-exact behaviour rests on the
unit tests and on two checker assertions that compare each new register with
the combinational form it replaced.

3.9 Half-open table and parking unit tests
------------------------------------------

The flow table's half-open tests and the binder's parking test are listed in
the table below. Each but ``ftab_halfpipe``, whose ports changed, failed on a
copy of the RTL from before parked contexts were built.

==================== ==========================================================================
Test                 Stimulus and checks
==================== ==========================================================================
ftab_halfrecord      records with every field random written to the half-open table and
                     read by a SYN and by an ACK; the whole record must come back, timer field
                     zero; after a load the sweep must give each entry the current load
                     number and root automaton states, and change nothing else
ftab_halftime        handshake entries aged by ``time_ns`` alone, with request time stamps
                     that would age nothing
ftab_park            four parked ways refuse a SYN, counted once; a rewrite in place is no
                     refusal; a full set replaces its one handshake way before an older
                     parked way; the sweep ages handshake ways and keeps parked ones
ftab_retry           six parked ways give six RETRY tasks in parking order with each flow's
                     key and hashes, 16 cycles apart at least and none repeated; ways
                     parked again are retried again; 40 parked ways around a stream of
                     refused inserts, where no retry may follow a refusal within 1,024
                     cycles
bind_park            refused inserts of holding and idle TCP flows, in FIN_WAIT and of UDP;
                     a refused holding flow's release job, after which its new snapshot is
                     parked with no second insert; a frame that rejoins during the release
                     job and is held, so a second job comes before the park; TCP inserts without a
                     place, parked or not, ended by an end job after the parked entry's
                     removal; parked contexts inserted, finding no place and refused again;
                     64 mixed write-backs answered out of order; every operation, job,
                     record (parked bit and holder) and result is checked against the
                     test's model
ftab_halfpipe        random operations back to back on four sets, with parked entries and
                     takes, against a model of ways, ranks, retry marks, queue pushes and
                     refusals
==================== ==========================================================================

3.10 Unit tests of mended defects
---------------------------------

Each test in the table below failed on the RTL before its mend and passes
with it. ``engine_synack_ack``, ``engine_reread``, the ``bind_*`` tests,
``seg_chunks``, ``seg_release``, ``seg_watermark``, ``seg_errors``,
``host_loader`` and ``age_records`` were extended in the same way.

====================== ========================================================================
Test                   Stimulus and checks
====================== ========================================================================
engine_expiry_wait     an expiry task queued before its context arrives and run past the
                       deadline (flow found active), then one queued after the deadline (flow
                       expired)
engine_expiry_scan     TCP frames in order and from below the scan point, and UDP frames, run
                       after an expiry and before the snapshot: scanned as the continued
                       stream, hits at their offsets, the verdict raised
engine_synack_repeat   the same SYN-ACK again after 15 responder bytes in SYN_RCVD and the
                       bytes resent (hits once), and responder bytes that acknowledge the
                       initiator's ISN plus one with the initiator in either direction
                       (SYN_RCVD kept, the resend stripped after the handshake)
engine_release_job     a release job on a flow without a slot that holds frames in both
                       directions, one of them taken by the cell ahead of the job in the
                       same holder: one release request with the holder and both scan
                       points, skipped ranges and frames scanned in order, hits at their
                       offsets, the holder cleared, the flow going on in order; an end job
                       on a holding flow with both spans retained: untracked, one release
                       request, both spans released; each job completes as a RELEASE task
                       without a frame
ftab_readfail          record reads that fail once and twice, and a poisoned state line under a
                       readable key line, with a memory model that fails a whole read when one
                       line fails: the second pass of key lines, the state line read alone,
                       the untracked context with the slot of a key line read cleanly, and
                       never the slot of a fingerprint match alone
ftab_ownfail           own-key inserts of a resident flow whose key line fails once, is
                       poisoned, or fails once with no free candidate: the insert keeps its
                       own slot after a second read, or ends as full with a table-full event,
                       and the table never holds two records of the flow
ftab_clearslice        a table clear while an expiry task's lookup sits in the lookup unit's
                       input slice must end
ftab_clearpaused       a table clear after DRAINED is read with the block paused, with the
                       wheel sending a task after that read, must end
ftab_clearretry        a table clear while a parked context's retry holds the stalled control
                       port and an expiry task's lookup waits behind it: the task is answered
                       with found = 0, only the retry is taken after the clear, and the task's
                       lookup never reaches the port
ftab_passlocked        five handshake lookups of a flow whose bucket a relocating insert holds,
                       with a lookup of other buckets after the first: the lookup of other
                       buckets is answered within 40 cycles and ahead of the held flow's, whose
                       lookups wait at least the shortest memory latency and are answered in
                       the order offered. A second lookup of a flow under a four-move insert,
                       set aside below its first lookup's place after a shorter move ends, is
                       answered after the first.
ftab_passwrite         an insert of a bucket that a relocating insert holds, then an insert
                       that shares its other bucket, then 200 inserts of other buckets at
                       148.8 Mpps: none refused, each of the 200 answered within 64 cycles
                       and some ahead of the held insert, and the two inserts of the shared
                       bucket take its slots in the order offered
ftab_ownlocked         an own-key insert of a resident flow whose key line fails once, and
                       behind it an insert that starts a mover on the flow's full bucket
                       while the read is in flight: the checkers hold (no bucket in two
                       movers), the retry is answered after the other mover with the slot
                       that holds the flow, and the table holds one record of it
ftab_newflows          16 seeds of 4,000 new flows with random buckets in a table of 8,192
                       buckets, each looked up and then inserted 300 cycles later, both at
                       148.8 Mpps with 150 to 400 ns of memory latency and the binder's 16
                       write-back IDs: no insert refused
mem_poison_lanes       a failed masked write followed by a successful masked write of other
                       lanes: the next read takes the error path until every failed lane is
                       rewritten
seg_cut                SEGMENT_CHUNKS cut from 4,096 to 256 with 384 chunks in use: no chunk
                       written past the region, free count zero while held chunks outnumber the
                       region
seg_inside             copies starting inside a run of two frames, exact and changed: held,
                       compared at read-back, changed copies dropped
seg_inside_run         39 flows, copies starting inside runs of three and eight frames (exact,
                       over two inner frames, at the run's start), inside or in front of the
                       first of two runs that they join, and behind a frame that joined two
                       runs or a copy placed before: held with no unchecked alert, every
                       such copy walked and every linked predecessor relinked, the changed
                       copies dropped at read-back
seg_inside_burst       as seg_inside_run with 130 flows on 20 engines and holds sent back to
                       back: holds refused while four wait for their walk and sent again,
                       the hold latency limit of seg_burst met by the holds that need no
                       walk
seg_inside_reset       as seg_inside_run with 130 flows on 20 engines, reset while holds wait
                       for their walk, then traffic on new flows
seg_victim             holders of 100, 120 and 20 chunks, the first with the lowest holder
                       index, and a watermark one chunk above the free count: the holder of
                       120 chunks is the one victim (the first holder of the highest class of
                       64 chunks and three evictions before)
seg_deficit            24 holders of 8 chunks and a watermark 92 chunks above the free count:
                       the twelve eviction tasks within 120 cycles and no thirteenth (298
                       cycles and 24 evictions before)
seg_victim_read        the victim of 120 chunks read back by its own flow while its task waits,
                       then a watermark one chunk above the free count: the holder of 100
                       chunks taken at once and the first task answered without a drain (no
                       second victim in 2,000 cycles before)
seg_task_hold          victims of 120 and 100 chunks with only the first task taken, then the
                       holder of 20 chunks marked on the freed tag 0 while the task of tag 1
                       waits: the offer unchanged until taken and the tasks taken in victim
                       order (the offer turned to tag 0 before)
seg_slot_note          holders whose holds came without a slot: the first noted before it is
                       chosen, the second chosen 1,000 cycles before its note, the third read
                       back by its own flow while it waits: tasks with the noted slot, two
                       records of reason 2 and none of reason 5 (the test drives the store's
                       slot-note input, which the store did not have before)
seg_copy_age           one held frame while 39 other flows on 20 engines hold and read back
                       32,838 frames of 20 B, then its hole filled: the frame read back and
                       every byte scanned (the read-back waited for the frame's copy until
                       the watchdog before)
seg_pbuf_free          frame store frames freed in the cycle after their last beat: no page
                       freed that the frame does not own
ret_entry_errors       comparisons whose page-table line reads with an error, 40 in 100: the
                       next comparison on the same reader must complete
parse_disabled_drop    the main cases with the block disabled, DISABLED_DROP set and ERR_DROP
                       0: every frame dropped
parse_disabled_forward the main cases with the block disabled, DISABLED_DROP clear and ERR_DROP
                       bits 1 to 12 set: every frame forwarded
parse_route            IPv6 frames with a type 0 or type 2 routing header, some behind a
                       destination-options or hop-by-hop header, at full rate: sums over the
                       final destination pass, sums over the header destination with segments
                       left are L4_CSUM
age_timer_error        24 UDP flows, then one timer block whose reads fail four times: exactly
                       one error record of reason 6 and no assertion
host_irq_answer        IRQ_COUNT 1, write responses 5 to 120 cycles late, a handler that takes
                       records only up to answered producer offsets: no record left untaken
                       with irq low
host_limiter           a burst of 60 alerts from a full bucket with the host port ready 5% of
                       the time taken within 70 cycles, 16 or 17 passing; one alert every 20
                       cycles for 20,000 cycles passing at the rate; 600 suppressed alerts
                       taken one a cycle
age_clear              the wheel alone, a table clear with a walk's block response, and then
                       with the response to a pop of the free chain, from two cycles before
                       to two cycles after the clear's cycle, and clears in the cycle of a
                       pop's start and up to two cycles after it: the clear ends 4,096 to
                       4,160 cycles after it starts, a tick follows within three periods, no
                       entry from before the clear comes out after it, 20 entries armed
                       after it come back, and no pop takes a block not pushed since the
                       clear
age_clear_release      a table clear in the cycle of a span task's outcome that let go of
                       spans, and one in the cycle of a visit's finish after its last
                       release: no span from before the clear released, the visit
                       assertions hold, and the sweep of a load started after each clear
                       ends within 80,000 cycles at a TICK_NS of 100
age_clear_task         40 idle UDP flows expire with the task port closed, and a table clear
                       comes while at least 8 visits wait for their tasks and one is on
                       offer: no task taken after the clear, every visit free 2,000 cycles
                       after it ends, and 60 flows after it age as the model has them
age_tick_start         the wheel stopped by a TICK_NS of 0, then restarted with eight UDP flows
                       in the next cycles, before the new tick counts are divided: every
                       flow expires within the expiry limit after its deadline
age_tail_fire          the wheel alone, one tick at a time with 1 to 20 entries: a tick of k
                       entries writes exactly k / 7 whole block lines of its own entries and
                       reads back exactly those blocks, and every entry comes out once,
                       after its tick fired
age_tail_flood         the wheel alone, 30,000 entries armed at 0.35 per cycle over 2 to 40
                       ticks ahead: at most one line write per seven entries (0.136), one
                       block read per line write, and every entry out once
age_tail_clear         the wheel alone, tails of one to six entries on 300 ticks and six full
                       blocks, cleared while a fired tick's tail waits for the visits: no
                       entry from before the clear comes out after it, and one entry armed
                       after it on each of 39 of those ticks comes out alone, with no line
                       write
age_tail_race          the wheel alone, six entries armed at the next tick and the seventh
                       offered from 13 cycles before its fire to one after, over 60 rounds:
                       the completing append must meet the detach in the cycle of the fire,
                       in stage A and in stage R at least once each, and every entry comes
                       out once, the completed block read only after its line write
====================== ========================================================================

3.11 Flow table tests at reduced table sizes
--------------------------------------------

The tests in the table below are copies of flow table unit tests, built
with 128 half-open sets and a fingerprint store of 2^16 buckets
(``FP_BUCKET_BITS``), the sizes at which the unit's tables are laid out
(Hiddenite-DPI Implementation, section 4). Each runs the stimulus, seed and checks of the test it
copies. They are the netlist runs of the fingerprint store, the half-open
table and the retry queue.

====================== ========================================================================
Test                   Copy of
====================== ========================================================================
ftab_lookup_reduced    ``ftab_lookup``
ftab_insdel_reduced    ``ftab_insdel``
ftab_clear_reduced     ``ftab_clear``
ftab_half_reduced      ``ftab_half``
ftab_park_reduced      ``ftab_park``
ftab_retry_reduced     ``ftab_retry``
====================== ========================================================================

3.12 Request order across the memory master's slices
----------------------------------------------------

The order rules of the client slices of ``hd_mem`` (Hiddenite-DPI
Architecture, section 6) are checked by the two unit tests below and by the
checker ``hd_mem_order_chk``, which is bound into ``hd_mem_order``. The
checker keeps its own copy of every slice with the cycle in which each
request was accepted, and fails when a slice offers a request that is not
its oldest, or while another slice still holds a write that the request
must follow. ``hd_order_slice_chk`` adds the slice's own rules: occupancy,
the registered ready, a head offered exactly when it waits on no peer, and
no wait longer than the entries that its peer holds.

=================== ==========================================================================
Test                Case
=================== ==========================================================================
hd_order_slice_test three slices on four addresses with random reads and writes, compared
                    with a queue model that stamps every take: a head must be offered exactly
                    when no older write to its address (or a write taken with it, by the
                    order rule) is held elsewhere, at least 1,000 slice cycles must be held
                    back by the order, and 400 cycles without conflicts must pass a request
                    through every slice in every cycle
mem_line_order      context and table writes keep the write arbiter busy while 240 rounds
                    send a read one cycle behind a write-back write, an urgent write one
                    cycle behind a timer write to the same line, a read accepted with a
                    write to its line, and two low-priority writes to one line accepted in
                    one cycle. Each round taken in its intended order must read the last
                    write, the scoreboard checks every read against the accept order, and
                    at least 60 slice cycles must be held back by the order.
=================== ==========================================================================

Both fail on copies of the design with the rule taken out. With the waits of
``hd_order_slice`` cleared at entry, ``hd_order_slice_test`` failed with 9,098
errors. With ``hd_mem_order`` naming no peer entry to follow,
``mem_line_order`` failed with 267 errors, among them reads that returned a
line older than the read, and ``hd_mem_order_chk`` fired on clients 2, 3
and 4. The same copy without the checker failed on the scoreboard alone.
In the design, ``mem_line_order`` held 2,769 slice cycles back and 176 of
its rounds were taken in their intended order, and ``hd_order_slice_test``
held back 14,135 slice cycles of 23,715 transfers.

4 Coverage
==========

Line and branch coverage is measured in the cycle-based simulator over the
top-level runs of ``make test``, so every test still runs once. When
``make coverage`` is named in the same make call, or ``COVERAGE=1`` is
given, the block's part is built with line and branch counters and the
suite binary with the counters of the harness's cover properties, and each
top-level run writes its own counts into its build folder. ``make coverage``
runs no test. It merges the counts of the selected runs and reports the
lines and branches of ``rtl/`` by unit and in total, less the exclusions of
section 4.2, and the count of every cover point of section 4.3. It fails
when a selected run left no counts (a run that stops before ``$finish``
writes none), when an exclusion takes out nothing and when a cover point
has no counts.

The target is 90% of the lines and 90% of the branches in total. A total
below it is reported as the known issue of the Hiddenite-DPI Known Issues,
section 4 (``COVERAGE_KNOWN`` in the Makefile), which does not fail the
target. The report is written to ``build/coverage/summary.txt``.

4.1 What is counted
-------------------

A line is a source line that holds a counted statement. A branch is one arm
of an ``if``, ``case`` or conditional operator on one source line, as the
simulator counts it. Counts are summed over the instances of a module, so
the 20 engines count as one source, and the copies of a line or an arm that
a loop or generate block unrolls count as one. The runs below give no
coverage:

* the unit tests and self-tests, which run in the event-driven simulator,
* the six top-level tests with the fingerprint preload, which run in the
  event-driven simulator (section 3.4),
* every run with ``SIM=`` naming the event-driven simulator.

The testbench, the reference model and the generated wrappers of the
part's libraries lie outside ``rtl/`` and are not counted.

4.2 Exclusions
--------------

Each exclusion is a row of ``dv/coverage/exclusions.txt`` with its reason,
and the report gives the lines and branches that each row takes out. A row
marked ``off`` names files that the coverage build gives no counters at
all, and the report fails when such a row matches no file or when one of
its files has counts. Both rows are marked ``off`` and are listed in the
table below.

========================== =====================================================
Files                      Reason
========================== =====================================================
``rtl/*/*_chk.sv``         checkers, which hold assertions and their own
                           bookkeeping and are not synthesized
``rtl/common/macros/*.sv`` simulation models of the RAM macros, which synthesis
                           takes from their libraries
========================== =====================================================

The row model that Verilator runs in place of the tiles of ``hd_ram_array``
(section 3.4) is built without counters by a directive in its source, and
the tiles' lines are not compiled there, so neither is counted.

4.3 Cover points
----------------

The cover points below name what must be seen at least once. The block runs
as a prebuilt library in the cycle-based simulator, so a cover property can
see only the block's ports. The points that the ports show are written as
cover properties in ``dv/top/env/hd_tb_cover.sv``, which the harness
instantiates beside the block, and are counted by ``make coverage``. They
are given in the table below.

============================ ========================================================
Cover property               Point and what is sampled
============================ ========================================================
``key_ipv4``                 IPv4, the EtherType after the tags of an accepted
                             first beat
``key_ipv6``                 IPv6, likewise
``key_no_tag``               no tag
``key_one_tag``              one tag (0x8100 or 0x88A8)
``key_two_tags``             two tags
``tcp_syn_with_data``        SYN with data, an IPv4 TCP SYN whose total length
                             exceeds its IP and TCP headers, when the TCP header
                             lies in the first beat
``table_full``               table full, a read of ERR_STATUS with bit 3 set
``memory_read_error``        HBM read error, a read beat answered with an error
``memory_write_error``       HBM write error, a write response with an error
``loader_refused``           load refused, a read of STATUS with LOAD_REFUSED set
``loader_error``             loader error, a read of ERR_STATUS with bit 4 set
``loader_number_wrap``       load number wrapping, a STATUS read with LOAD_NUMBER 0
                             after one with 255
``reset_frames_in_flight``   reset with frames in flight, reset asserted while an
                             ingress or egress beat or an HBM read is presented
``reset_first_cycle_access`` access in the first cycle after reset, a register
                             request in the first cycle with reset released
============================ ========================================================

The other points of the table below depend on state inside the block
(error classes, lookup source, TCP rules other than a SYN with data,
verdicts, hits, rings, relocation, poison, cells and the load number of a
resumed flow). They are not written as cover properties and are not
counted. Counting them needs cover properties bound into the units, which
the part's build would then have to hold beside the checkers. That is not
built.

===================== ===========================================================================
Group                 Points
===================== ===========================================================================
Error classes         each class 1 to 12, forwarded and dropped; two classes at once, with the
                      table's precedence deciding
Key                   IPv4 and IPv6; no tag, one tag, two tags; each FIELD_MASK bit clear;
                      both directions; equal flow IDs in one bucket
Lookup source         cell hit, half-open hit, HBM hit, fresh context, untracked, reread found,
                      reread none
TCP rules             in order, retransmission, above the scan point, out of window, RST at
                      the scan point, RST ahead of and below it, FIN in each direction, SYN
                      with data, sequence numbers across 2^32
Verdicts              each action class, verdict raised by a frame, a frame after a drop
Hits                  one hit, several outputs of one state, a literal across 2, 3 and 4
                      segments, a block of more than 64 hits
Rings                 pad record at the ring end on both rings, ring full with backpressure
Table                 insert, delete, insert finding its own key, relocation, relocation that
                      waits for a bucket in another chain, table full
Memory                read error, write error, poisoned read, poison cleared by a write, a
                      failed write that a newer write meets in its response cycle
Cells                 frame in the cycle of the last release, rejoin of a draining cell,
                      rejoin while the write-back waits for the write port, reference cap
                      reached, page share reached
Loader                load while drained, load refused, loader error, a flow resumed under
                      an older load number, the load number wrapping
Reset                 reset with frames in flight, access in the first cycle after reset
===================== ===========================================================================

4.4 Cost
--------

The counters were measured on the shared 8-core machine at a load average
of 6 to 14, with the block's part built at two make jobs, once without them
(``make test T='top_smoke top_reset'``) and once with them (``make test
COVERAGE=1 T='top_smoke top_reset top_random top_corners'``). Each run with
counters was made twice, the second time from a suite rebuilt on the same
part after the fix of section 4.5. The figures are given in the table
below.

=========================================== ========== ================ ============
Step                                        Without, s With, s          Change
=========================================== ========== ================ ============
block's part and suite, processor time      1,549.8    2,983.6          +93%
block's part and suite, wall time           1,139.0    1,668.5          +46%
``top_smoke``, processor time               57.2       79.1 and 66.0    +38%, +15%
``top_reset``, processor time               255.5      341.9 and 375.4  +34%, +47%
=========================================== ========== ================ ============

The suite held two tests without the counters and four with them. Its build
took 230 s and 223 s of wall time, so the difference lies in the block's
part. The counters cost far more than 15% of the simulation time, so they
are built only when ``COVERAGE`` is set, which the coverage goal of
``.ci/run`` does. The checkers and the RAM macro models are now built
without counters (section 4.2), which took the counters of the block,
engine aside, from 259,436 to 112,826. Section 3.4.2 gives the build and
run times measured before and after that change, and the Hiddenite-DPI
Known Issues, section 5, the estimate of the CI time made from them.

4.5 Results
-----------

The last run of ``.ci/run`` built the block's part and suite with coverage
counters and merged the counts of its 65 top-level runs of the cycle-based
simulator with ``make coverage``. The figures by unit are given in the
table below. The target of 90% of the lines and branches is met
(Hiddenite-DPI Known Issues, section 5).

========= ======================== ========================
Unit      Lines                    Branches
========= ======================== ========================
age       992 of 1,020, 97.3%      352 of 365, 96.4%
bind      305 of 312, 97.8%        117 of 123, 95.1%
cmgr      295 of 300, 98.3%        103 of 104, 99.0%
common    141 of 189, 74.6%        131 of 163, 80.4%
egress    274 of 274, 100.0%       88 of 88, 100.0%
engine    1,607 of 1,622, 99.1%    686 of 698, 98.3%
ftab      1,932 of 1,973, 97.9%    632 of 646, 97.8%
host      834 of 914, 91.2%        245 of 270, 90.7%
mem       489 of 490, 99.8%        219 of 221, 99.1%
parse     560 of 585, 95.7%        148 of 149, 99.3%
pbuf      272 of 274, 99.3%        138 of 140, 98.6%
ret       651 of 667, 97.6%        385 of 404, 95.3%
seg       1,736 of 1,767, 98.2%    731 of 758, 96.4%
top       90 of 90, 100.0%         10 of 10, 100.0%
total     10,178 of 10,477, 97.1%  3,985 of 4,139, 96.3%
========= ======================== ========================

The checkers, the RAM macro models and the row model of the RAM arrays are
built without counters (section 4.2). Of the 14 cover properties, that run
hit every one but ``table_full`` and ``loader_error``.

5 Planned cases
===============

The cases below belong to parts that are not built yet or to a state that
a top-level run can't reach. Each is written down here so that its test is
ready when the part lands. The half-open replacement and rebuild rules of
section 5.3 of the specification are built and covered by the unit tests
``ftab_flood`` and ``engine_synack``, and at the top level by
``top_syn_flood``. The teardown that meets an eviction, the refused
insert of a holding flow, the full holder table and the retry without a
place, planned here before, are run by ``top_reasm_evict``,
``top_syn_park``, ``top_holder_full`` and ``top_parked_release``.

5.1 Four parked ways in one set
-------------------------------

Stimulus: five connections whose keys share one half-open set complete
their handshakes while the HBM port takes no request, so the first four are
parked, and the fifth connection's SYN arrives.

Expected: the fifth context is refused and counted in PARK_REFUSED, the
four parked ways stay, and once the port opens the four are inserted and
scanned. The model expects PARK_REFUSED to be 0 (section 2.2), so the test
needs the model to follow the set's ways as ``top_syn_flood`` does.

6 Not yet covered
=================

The items below have no top-level test yet:

* DR-5, DR-9 to DR-12,
* the timeout of the states CLOSED, NEW, SYN_SENT and SYN_RCVD, which no
  record in HBM holds at a wheel visit, because a CLOSED record is deleted at
  its write-back and half-open flows stay on chip (``top_accounting`` sets it
  to three units, so that a flow given it by mistake would expire early),
* the window check outside RST handling, ring wrap with pad records, table
  full and relocation beyond ``top_expiry_race`` and ``top_reasm_evict``,
  the alert rate limiter's suppressed count in the next alert record,
  interrupts, and the loader's refusal and error,
* PARK_REFUSED and a retry that finds no place (planned cases 5.1 and 5.2),
* a wheel entry that finds no free block (WHEEL_NO_BLOCK, error code 5) and
  a timer block that can't be read (error code 6), which need the timer
  region filled or an error planted in it,
* the close burst of DR-26 and the move of a flow whose tick is backlogged,
  which the top level can't time; they belong to the unit tests of
  ``hd_age`` and ``hd_ftab``.

7 Mutants
=========

7.1 Flow
--------

The unit tests are checked against planted faults. The mutant table
``dv/mutants/mutants.tsv`` holds one row for each fault, with the file and
line, the old and the new text, the unit test that must catch it, the kind
of line (control or datapath), the operator and a note. The faults are
deliberate test bugs. Each is applied to a copy of the RTL in
``build/mutants/<id>``, and no product file or switch of the design holds
one.

``make mutants`` first runs each test named in the table on an unchanged
copy and then each row's test on its mutant's copy, all in the simulator,
which built and ran a unit test in 1 to 27 s where Verilator took 84 s and
more. When ``make test`` runs such a test alone in the same simulator and in
the same make call, as in CI, the unchanged outcome is taken from that run
instead, which has the same sources, command and seed, and a pass that took
longer than the mutants' limit of 180 s counts as a time-out. ``UNIT=<unit>`` runs the rows of one unit. The CI script calls
``make mutants``, so a unit's rows run in CI from the landing in which its
own tests pass, and the rows do not wait for the top level. Each row ends
with one of the outcomes in the table below.

=============== ================================================================
Outcome         Meaning
=============== ================================================================
killed          the mutant built and its test failed by an assertion, a
                mismatch or the testbench's cycle watchdog
survived        the test passed
equivalent      a survivor whose note records a proof of equivalence
not-proved      such a survivor whose proof, rerun, failed or gave no answer
no-build        the simulator refused the changed source
line-gone       the old text is no longer in its file
timeout         no end within 180 s of wall-clock time
no-baseline     the test fails on the unchanged copy, so the row is not judged
=============== ================================================================

The target passes when every row is killed, proved equivalent or waived. At
most two rows may be waived, each with its reason in the table. A build
error or a wall-clock time-out is never a kill. A row that does not build or
has lost its line fails the target until ``make mutants-prune`` moves it to
the table's list of rows that left, and a later ``make mutants-draw`` only
adds rows.

A proof synthesizes the mutant's unit and compares it with the unchanged RTL
in the equivalence checker (``make mutants-equiv ID=<id>``). It takes
several minutes per unit, so ``make mutants`` accepts a recorded proof
without rerunning it, and ``MUTANT_PROVE=1`` reruns every one.

7.2 Draw
--------

``dv/mutants/mutants.py`` draws the lines. It keeps the lines of
``rtl/<unit>/*.sv`` that can carry a fault, without checkers, comments,
declarations, ports, instances, generate loops and lines that repeat in
their file. ``shuf`` orders them once from a fixed random source, and the
first 15 control lines and the first 15 datapath lines in that order are
taken. The table's header gives the rule for control lines and the list of
operators. The test of a row is the quickest unit test of its unit that runs
the line, from a map of files and words to tests written from the tests.

The first draw took its 30 lines from ``hd_parse``, ``hd_pbuf``,
``hd_cmgr``, ``hd_mem``, ``hd_engine``, ``hd_bind``, ``hd_egress`` and
``hd_host``. ``hd_ftab``, ``hd_age`` and the memory read path
(``hd_mem_rd``) were being rebuilt and were left out. The table was
committed before any of its mutants ran.

The second draw took six lines from ``hd_age`` and ``hd_mem_rd``, once their
own tests passed, with the command below. Its exclusion leaves every file of
``rtl/mem`` out but ``hd_mem_rd.sv``, whose lines the first draw did not
see. It took three control and three datapath lines from 506 candidates, and
the rows were written to the table before any of them ran.

.. code-block:: sh

   make mutants-draw MUTANT_DRAW_UNITS='age mem' MUTANT_DRAW_COUNT=6 \
     MUTANT_DRAW_EXCLUDE='rtl/mem/hd_mem(?!_rd\.sv).*'

A row of ``hd_age`` runs ``age_sweep``, the quicker of the two wheel tests,
or ``age_records`` for a line of ``hd_age.sv`` about records.

The third draw took six lines from ``hd_ftab`` and ``hd_seg`` once their own
tests passed, with ``make mutants-draw MUTANT_DRAW_UNITS='ftab seg'
MUTANT_DRAW_COUNT=6 MUTANT_DRAW_EXCLUDE=``, three control and three datapath
lines from 2,064 candidates. A row of ``hd_ftab`` runs ``ftab_insdel`` and
one of ``hd_seg`` runs ``seg_random``, unless a word of the line names a
narrower test in the script's map.

The fourth draw took six lines from ``hd_ret`` once its ten unit tests
passed, with ``make mutants-draw MUTANT_DRAW_UNITS=ret MUTANT_DRAW_COUNT=6
MUTANT_DRAW_EXCLUDE=``, three control and three datapath lines from 545
candidates. The rows were written to the table before any of them ran. A row
of ``hd_ret`` runs ``ret_random``, unless a word of the line names
``ret_errors``, ``ret_busy`` or ``ret_clear`` in the script's map.

7.3 Results
-----------

The table below gives the outcome of each unit's rows in one run of
``make mutants`` after the second draw, on the committed RTL with the new
test ``mem_reset``. The run took 4 min 17 s at ``-j3`` on a shared machine.

========== ====== ====== ======
Unit       Rows   Killed Waived
========== ====== ====== ======
hd_parse   7      7      0
hd_pbuf    3      3      0
hd_cmgr    3      2      1
hd_mem     3      3      0
hd_engine  9      9      0
hd_bind    1      1      0
hd_egress  1      1      0
hd_host    5      4      1
hd_age     4      4      0
Total      36     34     2
========== ====== ====== ======

After that run, the wheel's list walk moved from ``hd_age_wheel`` to the new
``hd_age_walk`` and was rewritten, so the line of M33 is gone and the row has
left the table (``make mutants-prune``). The split of ``hd_engine`` moved the
lines of M21 and M28 to ``hd_engine_event.sv`` and ``hd_engine_records.sv``,
where M28's source is now the port ``dlv_record``. Their rows follow the
lines, and every ``hd_engine`` row was killed again on the split RTL
(``make mutants UNIT=engine``). ``make mutants UNIT=age`` killed the other
three rows of ``hd_age`` on the new wheel.

The rows of the third draw ran on the working RTL with the outcome in the
table below. The second run was made after the new tests and test changes
listed below (``make mutants UNIT=ftab`` and ``make mutants UNIT=seg``).

=========== ====== =========== ============ ==========================
Unit        Rows   First run   Second run   Survivors of the first run
=========== ====== =========== ============ ==========================
hd_ftab     2      0 killed    2 killed     M38, M40
hd_seg      4      3 killed    4 killed     M39
=========== ====== =========== ============ ==========================

M41 (the victim search, bit 0 of the found holder stuck at one) and M42
(``hd_seg_chunks``, bit 0 of the group index stuck at one) survived
``seg_random``. M41 is killed only by ``seg_evict12``, and its row's test
was changed to it. Its row now plants the same fault in the taken holder of
``hd_seg_buckets``, which replaced the classes of 64 chunks, and
``seg_evict12`` still kills it (``make build/mutants/M41.result``). M42 was first killed only by the cycle watchdog of
``seg_bytes``, after 155 s of a 180 s limit, and a later run on a loaded
machine passed that limit, which counts as no kill. Its row's test is now
``seg_chunks``, which drives the chunk allocator alone and fails in about a
second on the mutant because the even groups are never offered. M38, M39 and M40
survived every test of their unit and are now killed as the list below
gives.

* M38 (``hd_ftab_look``, the in-flight compare of the second bucket turned
  to not-equal) marks a relocation's victim bucket busy while any lookup of
  another bucket is in flight, so a move waits for the whole lookup stream to
  end. ``ftab_insdel`` runs no relocation. ``ftab_reloc`` now also inserts a
  flow that needs one move while lookups of other buckets are offered at one
  every two cycles for 6,000 cycles, and requires the insert to finish before
  the stream ends. It took 184 cycles on the product and 6,005 on the mutant.
  The row's test was changed to ``ftab_reloc``.
* M40 (``hd_ftab_task``, the entry loop started at 1) never marks task entry
  0 busy, so every task takes entry 0 and a later task overwrites an earlier
  one still in flight. ``ftab_task`` now also offers 16 tasks back to back
  on both sources, every fifth with a stale flow ID, and requires exactly one
  outcome per tag, found with the key, slot and flow ID of its own flow or
  refused when stale. The mutant fails it with 16 errors.
* M39 (``hd_seg_chunks``, the candidate valid as group valid or member
  found, not and) makes a checkout of the group's last word in the two
  cycles after a checkout empties the group. When that word has no free
  chunk, the cache then holds an empty word, and a free to it in the cycle
  after the next checkout is overwritten by the checked-out word and lost.
  No ``hd_seg`` test frees at that cycle. The new test ``seg_chunks`` runs
  the allocator alone with 16,384 chunks in four groups against a model of
  the free set. It fills the store. Then, for each group and each spacing
  from 0 to 15 cycles, it frees and takes back a chunk of the group's first
  word and frees a chunk of the second word and, after the spacing, one of
  the last word. It then runs random takes and frees for 20,000 cycles and
  drains and refills the store. Every free chunk must be offered within 64
  cycles and never twice, and the free count must match the model. The
  mutant loses the chunk at a spacing of 5 cycles. The row's test was
  changed to ``seg_chunks``.

In the first run of each draw, the rows in the list below survived and were
handled as it gives.

* M02 (``hd_cmgr``, the protocol flag of the context request stuck at TCP)
  survived ``cmgr_rules``, whose lookups are all TCP. The new test
  ``cmgr_udp`` mixes UDP and TCP flows, and the context request check now
  also compares the protocol flag, direction, buckets and fingerprint.
* M15 (``hd_host``, the record count of the interrupt coalescing) survived
  ``host_rings`` and is killed by ``host_irq``, which checks the count. The
  row's test was changed to it.
* M21 (``hd_engine``, the flags of the port-reuse flow-end record) survived
  ``engine_inorder``, which never reuses a port. Its test was changed to
  ``engine_reread``, whose stash case reaches the record.
* M01 (``hd_cmgr``, the delivery pulse of the directory stuck at one) and
  M16 (``hd_host``, the first-beat flag of the hit merge) are waived, each
  with its reason in the table. Their proofs of equivalence gave no answer
  within 900 s.
* M35 (``hd_mem_rd``, the valid flag of the recorded read set during reset)
  survived ``mem_forward``, which resets the unit only once, before any
  traffic. With the fault, the first cycle after a reset marks the slot of
  the last read before it as waiting for HBM, and a later write to that
  line is held until a read of the same pool reuses the slot. The new test
  ``mem_reset`` reads a line, resets the unit when it is idle and requires a
  write to that line to complete within twice the longest HBM latency and
  200 cycles. It kills the row.

The rows of the fourth draw ran on the working RTL with the outcome in the
table below (``make mutants UNIT=ret``, 58 s at ``-j3``). ``ret_random``
killed every row, M43 and M44 by mismatches and M45 to M48 by the
testbench's cycle watchdog, 14 to 37 s into the 180 s limit. The two waived
rows stay M01 and M16.

========== ====== ====== ======
Unit       Rows   Killed Waived
========== ====== ====== ======
hd_ret     6      6      0
========== ====== ====== ======

8 Formal proofs
===============

``make formal`` proves properties of the chunk allocator (``hd_seg_chunks``)
and of the two halves of the binder, its completion path (``hd_bind_cpl``)
and its write-back (``hd_bind_wb``), that a read of the memory master's
write queue (``hd_mem_wq``) returns the latest write (section 8.6), and of
the context manager (``hd_cmgr``, section 8.5), at small sizes. Each unit has a harness
in ``dv/formal/<unit>`` that wraps it, limits its inputs to the interface
rules and follows one chunk, completion or write-back command that the
solver picks and keeps. A property proved for an arbitrary item holds for
every item. Each task of a proof file is one job, and a job passes only when
the proof or cover run ends in PASS. A failed, undecided or timed-out proof
and an unreached cover fail the target. The tools and their settings are
listed in ``tools``.

8.1 Harnesses
-------------

The harnesses run the units at the sizes in the table below.

============== ========================================= =================================================
Unit           Size                                      Input rules assumed
============== ========================================= =================================================
hd_seg_chunks  CHUNK_BITS 8: 256 chunks in 4 words of 64 reset in the first cycle; a free names a chunk of
               bits, word RAM in flops                   the store; the watched chunk is freed only after
                                                         its take, while any other chunk may be freed at
                                                         any time, twice or never taken
hd_bind_cpl    20 engines (the package's ENGINES, which  reset in the first cycle; an engine holds valid
               has no parameter), MERGE_DEPTH 2 and the  and data until its completion is taken and names
               shipped 4                                 itself; egress ready is free
hd_bind_wb     20 engines, ENTRIES 2                     reset in the first cycle; a command is held until
                                                         taken; a cell has one command at a time (R3); an
                                                         engine answers a snapshot two cycles after taking
                                                         its request, with any value; the flow table
                                                         answers only an operation it was sent, with that
                                                         operation's entry and cell; every ready, delivery
                                                         and expiry is free; the table base is fixed
============== ========================================= =================================================

8.2 Properties
--------------

Every property below is proved in the job of its unit. The harness asserts
it as a clocked assertion of one expression, and its concurrent form, under
the same name, is in the ``*_fv_chk.sv`` file of the unit beside the
harness. These checkers are bound into the unit for simulation.

==================== ==================================================================
Property             Statement
==================== ==================================================================
a_offer_free         a chunk offered lies in the store and is not taken
a_held_once          while the allocator is ready, a chunk not taken is held free in
                     exactly one place (checked-out word, checkout in flight or word
                     RAM with its pending operation), and a taken chunk in none
a_count              while ready, the free count is the store size less the chunks
                     taken
a_progress           while ready with a free chunk and nothing offered, an offer
                     follows within 6 cycles
a_pop_accepted       a completion leaves only after it was merged
a_depth              at most MERGE_DEPTH completions are merged and not yet seen to leave
a_release_pops       every release taken by egress is a completion leaving
a_release_order      the completion that leaves in place N of the merge order is the
                     one merged in place N, released exactly when it has a frame, with
                     its own handle, verdict and strip
a_reference          the reference return follows in the next cycle, for the
                     completion's own cell, and never for a read-back frame (R8)
a_control            a control task's outcome follows with its kind, tag, activity
                     and retained-copy result
a_expiry             an expiry that found its flow idle is reported for its own cell
a_outputs_follow_pop no reference, outcome or expiry without a completion leaving
a_fair               an engine waiting with a completion is passed over fewer than 20
                     times
a_snap_cell          the snapshot of a command is read from the command's own cell
a_write_once         a command writes its context at most once, as a state-line write
                     or a flow-table operation
a_write_after_snap   the write follows the command's snapshot
a_line_write         a state-line write is due by the snapshot (tracked, not closed,
                     not half-open, with a slot) and carries its state line to its
                     slot's line
a_table_write        a flow-table operation is due by the snapshot and carries its
                     record, slot and cell; after a release job an insert is never sent,
                     and the snapshot is parked unless it holds segments again
a_done_in_flight     every result names a cell with a command in flight
a_done_after_write   a command's result carries its generation and follows its accepted
                     state-line write, its flow-table answer, or a snapshot that needs
                     no write (untracked, or closed and already ended)
a_done_slot          the result's slot is the snapshot's after a state-line write and
                     the flow table's answer after an operation, cleared on a refused
                     insert (R4)
==================== ==================================================================

The invariants that make the induction step hold (``h_`` names) are proved
with the properties. They read the units' internal state, which the
simulation checkers also read. In simulation ``a_held_once`` is checked for
two chunks each cycle, the chunk last freed and one that steps through the
store, and ``a_fair`` is checked by ``a_no_starvation`` of the round-robin
arbiter's own checker. The write-back checker for simulation matches
snapshot answers to requests in request order and checks that order
(``a_snap_order``), where the harness takes the two-cycle answer as a rule.
The 6-cycle bound of ``a_progress`` is the least that was proved. At 5
cycles the base case held to depth 8 but the induction step failed, so that
bound is undecided.

8.3 Results
-----------

The jobs gave the results below in one run of ``make formal`` with all seven
jobs at once, 148 s wall in all, on the shared machine at a load average of
about 18. Each proof is a k-induction by the smtbmc engine with the bitwuzla
solver, and a full proof, not a bounded one.

=========================== ====================== ===== ======================== ========
Job                         Properties             Depth Result                   Wall
=========================== ====================== ===== ======================== ========
seg_chunks prove            4 and 6 invariants     8     proved                   34 s
seg_chunks cover            3 covers               24    all reached by step 10   29 s
bind_cpl prove              9 and 5 invariants,    3     proved                   60 s
                            MERGE_DEPTH 2
bind_cpl prove_shipped      the same, MERGE_DEPTH  3     proved                   70 s
                            4
bind_cpl cover              4 covers               24    all reached by step 21   113 s
bind_wb prove               8 and 16 invariants    3     proved                   63 s
bind_wb cover               10 covers              22    all reached by step 19   234 s
=========================== ====================== ===== ======================== ========

In a later run of ``make formal`` with the four jobs of ``hd_cmgr`` beside
them (section 8.5), these seven jobs passed again in 24 s to 254 s each, the
longest being ``bind_wb prove``. The two ``bind_wb`` rows are from a run of
those two jobs alone (``make build/formal/bind/bind_wb.prove.result`` and
``build/formal/bind/bind_wb.cover.result``) after the park that follows a
release job was added, whose two covers need depth 22. With the slot-note
port of the binder in the harness, ``bind_wb cover`` took 320 s
(``make build/formal/bind/bind_wb.cover.result`` beside a CI run), past the
280 s that a job was allowed until then, so a job is now allowed 600 s.

Faults planted in copies of the units fail the proof jobs, the simulation
checkers or both, as listed below. A proof job that meets a fault beyond its
base case ends with a failed induction step (result UNKNOWN), which fails the
job.

============================================= ================================ ====================================
Fault in a copy                               Proof job                        Simulation
============================================= ================================ ====================================
free to the word RAM drops the freed bit      fails (``a_held_once``)          ``seg_chunks`` fails
                                                                               (``a_freed_held``, and the test's
                                                                               own check)
reference returned for a read-back completion fails (``a_reference``)          ``bind_readback`` fails
                                                                               (``a_reference``)
state-line write tagged with the table        fails (``a_write_after_snap``)   ``bind_writeback`` fails (four
queue's entry                                                                  properties), the test itself passes
refused insert keeps the answer's slot        fails (``h_watch_result``)       ``bind_writeback`` and
                                                                               ``bind_throttle`` pass, because no
                                                                               refusal carries a slot
============================================= ================================ ====================================

With the checkers added to their sources, ``seg_chunks`` and the five
``bind_*`` tests pass in the simulator, in both simulators for
``seg_chunks`` and ``bind_readback``.

8.4 Not proved
--------------

The items below are not proved.

* The page accounting of ``hd_cmgr`` (the ring of page counts and the pages
  queued per cell), whose frame page RAM answers with free data in the
  proof, and a bound in cycles on how long a write-back result stays held
  (section 8.5).
* The read tags of ``hd_mem``. Its sizes are constants of its package, with
  no parameter.
* The read compare and read path of ``hd_mem`` (``hd_mem_rcmp`` and
  ``hd_mem_rd``), which the write-queue proof plays in its harness
  (section 8.6), write errors with the poisoned table, and the W channel
  data between the queue and HBM.
* The teardown notices and segment releases of ``hd_bind_wb``, and progress
  of a write-back.
* The two-level summary of the allocator, which starts at 8,192 chunks
  (CHUNK_BITS 13). The proof at 256 chunks has one level.

The engine abc pdr was tried first. On the allocator, with a full copy of
the taken chunks and again with one watched chunk, neither run had finished
after 10 minutes, and on the completion path one run had not finished after
5 minutes. All three were stopped, and the proofs use k-induction with the
invariants above.

8.5 Context manager
-------------------

``hd_cmgr`` is proved at two engines of two cells (ENGINE_COUNT 2,
CELL_COUNT 2) with four flows, whose keys are the values 0 to 3. The
reference cap and every other size are the package's. The harness in
``dv/formal/cmgr`` follows one cell and one flow that the solver picks and
keeps. A lookup of the watched flow carries its arrival number in the low
three bits of its handle and a set top bit, which no other lookup or control
task carries. The directory states and the cell keys are read through packed
views bound into the unit.

The frame page RAM, a macro RAM at the package's 2,048 frames, is replaced
in the proof by a RAM whose read data is free. Every frame's page count, and
so every page limit outcome (join or drop), is therefore allowed. The ring of
page counts (64 entries of 7 bits at these sizes) stays in flops as in the
RTL, and the pages queued per cell follow the free counts. No property
depends on the page counts, so this abstraction only widens the behaviour
that is proved, and the page accounting itself is not proved.

The harness assumes the input rules below, one assumption each in
``hd_cmgr_fv.sv``. The rules R3 and R5 are those of the Hiddenite-DPI
Architecture, section 4.2.

================ ==============================================================
Input            Rule assumed
================ ==============================================================
reset            low in the first cycle only
lookup, control  valid and request held until ready
lookup           a packet of one of the four flows; the watched flow's handle
                 carries its arrival number, and no other handle has the top
                 bit set
control          not a packet, one of the four flows, top handle bit clear
context delivery only for a cell with a context request taken and not yet
                 answered
reference return only once the cell's context was delivered (R5), and only for
                 a cell with a task not yet returned
write-back done  only for a cell whose command the binder took, not in the
                 same cycle (R3)
other inputs     free (ready signals, descriptors, free pages, configuration)
================ ==============================================================

The properties below are asserted as clocked assertions of one expression in
the harness. Their concurrent forms, under the same names, are in the unit's
checker ``rtl/cmgr/hd_cmgr_own_chk.sv``, which follows every cell and checks
order over all packets. It is in ``rtl/cmgr/cmgr_chk.f``, so it runs in every
``cmgr_*`` unit test and is bound into the unit in the top-level builds.

==================== ==========================================================
Property             Statement
==================== ==========================================================
a_alloc_free         a cell opens for a new flow only with no reference out, no
                     write-back in progress and no return since its last
                     command was taken
a_free_written       a cell leaves the directory only under the same three
                     conditions, so its context was written after its last
                     reference returned
a_write_single       a command is not issued while the cell's previous one is
                     in progress
a_write_after_return a command leaves the queue only after a reference
                     returned since the cell's previous command left it
a_task_engine        every task names an engine and cell of the unit
a_flow_one_cell      at most one cell holds the flow
a_flow_order         the flow's tasks and drops leave in arrival order, none
                     twice and none skipped
a_flow_cell          a task of the flow goes to the cell that holds the flow
a_flow_single        the flow never leaves as a task and a drop in one cycle
a_drain_progress     a DRAINING cell has its write-back pending, picked, on the
                     port, being written or its result applied, or holds a
                     result (job ``drain``)
a_held_pinned        a result is held only in the cycle after one in which a
                     lookup in flight matched the cell (job ``drain``)
==================== ==========================================================

The first nine properties, in ``prove``, state that a flow is resident in at
most one engine, that each residency ends in exactly one write-back of its
latest context, and the per-flow order. The ``drain`` job adds the two that
rule out a cell left DRAINING with no write-back. The invariants that make
the induction step hold (31 assertions with ``h_`` names, most of them one
per cell) are asserted beside the properties in both jobs, and none is
assumed. They are listed by group in the table below.

======================================= ========================================================
Group                                   Invariants
======================================= ========================================================
cell state against counts               h_state_count, h_pending, h_count, h_count_cap, h_free,
                                        h_busy_loaded, h_task_cell, h_free_cells, h_credit
write-back busy against the command     h_busy, h_one_stage, h_queued_changed, h_cmd_range,
queue                                   h_changed, h_unwritten
pinned cells against lookups in flight  h_held, h_held_one, h_slot, h_stages, h_commit_cell
one occupied cell per flow              h_keys_distinct, h_cell_key, h_stage_keys
per-flow order                          h_arrivals, h_out_number, h_decide_number,
                                        h_search_number, h_search_kind, h_decide_kind,
                                        h_hold_kind, h_out_kind
======================================= ========================================================

With the invariants of the bounded check that came before, the induction
step failed at depth 8, last on the state of a DRAINING cell, which was the
fault listed in the known issues. After that fault was fixed (the write-back
result is held, Hiddenite-DPI Architecture, section 4.2, R1), the step still
failed on two lookups in adjacent stages and on a command register that named
a cell outside the unit, and it held once ``h_slot``, ``h_stages`` and
``h_cmd_range`` were added. Bounding the upper bits of the keys
(``h_cell_key`` and ``h_stage_keys``) cut the run time of one such job from
186 s to 78 s, both at a load average above 30. At depth 4 the step fails (``h_state_count``), and
depth 5 was not tried.

The jobs gave the results below in one run of ``make formal``, with all
eleven jobs of the four units, 254 s wall in all, on the shared machine at a
load average of 13 to 23 on 8 cores.

=================== ============================ ===== ============================
Job                 Mode and engine              Depth Result and wall time
=================== ============================ ===== ============================
hd_cmgr prove       k-induction, smtbmc bitwuzla 6     proved, 160 s
hd_cmgr drain       k-induction, smtbmc bitwuzla 6     proved, 192 s
hd_cmgr cover       cover, smtbmc bitwuzla       18    5 covers reached by step 17,
                                                       218 s
hd_cmgr cover_moved cover, smtbmc bitwuzla       20    ``c_flow_moved`` reached at
                                                       step 19, 166 s
=================== ============================ ===== ============================

Without the other units' jobs, the two proofs took 108 s and 114 s side by
side, and a single cover job of all six covers to depth 20 took 100 s. In ``make formal`` at a
load average of about 30 that single job ran past the 280 s then allowed to a
job, so the deepest cover runs as a job of its own. The cover jobs reach
their covers with the assertions removed (``chformal``), because these are
proved in the other two jobs, and write no waveforms, which took 30 to 45 s
a trace in the first runs. The covers are the five of the bounded check and
``c_held_dropped``, a held result on the watched cell after the lookup that
pinned it has left.

Faults planted in copies of the unit gave the results below. A fault beyond
the base case ends in a failed induction step (result UNKNOWN), which fails
the job.

=========================================== ==================================
Fault in a copy                             Proof job
=========================================== ==================================
a write-back result that meets a cell with  ``drain`` fails
no references and a lookup in flight ends   (``a_drain_progress``), 62 s
the write-back at once, as before the fix
a held result and a new one that remove a   ``prove`` fails (``h_free_cells``),
cell each in one cycle count as one removal 63 s
a write-back done removes the cell even     ``prove`` fails
when a reference returned since the command (``a_free_written``), 55 s
the resolve stage does not forward an       ``prove`` fails
allocation made by the lookup ahead         (``h_keys_distinct``), 56 s
a drop carries the next lookup's handle     ``prove`` fails (``h_arrivals``),
                                            58 s
=========================================== ==================================

The last three are the faults of the bounded check that came before, which
failed it at steps 17, 9 and 8. Each of the five passed the base case to
depth 6 and failed the induction step. The faults ran two or three at a
time.

The 11 ``cmgr_*`` unit tests pass in the simulator with the checker in their
build lists (``make test UNIT=cmgr``). ``cmgr_drain_drop`` steps the return
of a frame and the done of the cell's earlier write-back across the pipeline
of the next frame's lookup, 120 offsets in all, with 16 pages free, and one
of them reaches the case (a done that meets the cell with no references
while a lookup has matched it, and the page limit then drops that lookup).
It also passes in Verilator (``make test T=cmgr_drain_drop SIM=verilator``).
On a copy of the RTL before the fix the same test fails: the cell never
leaves (``no drain``), and ``a_drain_busy`` and ``a_drain_progress`` fail.
With the checker bound into the whole block, ``top_smoke`` passed
(``make test T=top_smoke``, 425 s), and no other top-level test was run.

8.6 Memory master write queue
-----------------------------

A context read returns the latest write because every write waits in the
address-matched write queue of ``hd_mem`` (``hd_mem_wq``) until HBM has
answered it and no read is pinned to it. The job ``mem_wq``
(``dv/formal/mem``) proves at small size that a read of a line never returns
an older value of a byte than the latest write accepted before it. The queue
has parameters for its entry and read-slot counts, whose defaults are the
shipped 128 and 128. The proof runs 6 entries and the one read slot of the
watched read, with every index at the package's width. The line RAM is
replaced for the proof by a flop RAM with the same ports and timing
(``hd_mem_line_ram_flops.sv``), so that its words can be read.

The harness watches one line and one byte lane that the solver picks and
keeps, and keeps the lane's latest value from the accepted writes. It plays
one read of the watched line at a time as ``hd_mem_rcmp`` and ``hd_mem_rd``
handle it: the compare three cycles after the accept pins the entry it hits,
the read holds its slot busy with its line missed from the cycle after the
accept until its HBM data comes, unless a full entry answers it, and the
answer takes the entry's bytes over the HBM bytes at the release of its pin.
It also plays an HBM slave that takes a write's data as the queue reads it
for the W channel, writes it into the lane at a cycle of its choice and
answers it at any later cycle, in any order. The property ``a_read_latest``
is a clocked assertion of one expression: a read whose lane no write touches
between its accept and its answer returns the lane's value at its accept. A
read that meets a later write to its lane may return either value and is not
checked. The harness assumes the input rules below.

=================== ===============================================================
Input               Rule assumed
=================== ===============================================================
reset               low in the first cycle only
write               taken only while the queue has space, as the accept of ``hd_mem``
                    grants it
write response      OKAY, for a write whose data the slave has written, in any order
AW and W ready      free
other reads         pin only matching entries, at most seven times each and not in
                    the watched read's compare cycle; release only pinned entries,
                    not in the watched read's release cycle
poisoned table      empty, because no write fails
=================== ===============================================================

The invariants that make the induction step hold (``h_`` names) are proved
with the property. They tie the lane's value to the accept pipeline, to the
entry that holds the line (at most one per line), to HBM when no entry holds
the lane, and to the write in flight of every entry, and they keep the space
check, the pin counts and the issue stages consistent. Three covers show a
read answered from a hit, a read answered from HBM after a write of the lane
was written there, and a write held back by a read at HBM, and three more an
entry made DIRTY, two entries in use and a hit whose lane came from HBM.

The jobs gave the results below in one run of
``make $(BUILD)/formal/mem/mem_wq.prove.result $(BUILD)/formal/mem/mem_wq.cover.result -j2``
on the shared machine at a load average of about 20, well inside the 280 s that a job
was then allowed. The proof is a
k-induction by the smtbmc engine with the bitwuzla solver, with an induction
length of 3, and a full proof, not a bounded one. At length 2 the step fails.

=============== ============================ ============== =========================== ======
Job             Checks                       Depth          Result                      Wall
=============== ============================ ============== =========================== ======
mem_wq prove    a_read_latest and 42         induction 3    proved                      114 s
                invariants
mem_wq cover    6 covers                     14             all reached by step 11      124 s
=============== ============================ ============== =========================== ======

Faults planted in copies of the queue gave the results below.

============================================= ========================================= ==========================
Fault in a copy                               Proof job                                 Bounded run from reset
============================================= ========================================= ==========================
a new entry takes every strobe, not the       fails, base case held to depth 3 and the  fails at step 5
write's own                                   step failed (``h_miss_entries``)          (``h_data``)
the W1 compare ignores the write in W2        fails, base case held to depth 3 and the  fails at step 5
                                              step failed (``h_w2_new_line``)           (``h_w2_new_line``)
writes do not wait for reads at HBM           proved, because without a failed write a  not run
                                              write that passes a read at HBM is newer
                                              than the read, which may then return it
============================================= ========================================= ==========================

The bounded runs are the proof job in mode bmc to depth 12, run by hand on
the copies.

The concurrent form of the property is ``a_read_latest`` in
``hd_mem_fresh_chk``, bound into ``hd_mem`` and listed with its checkers. It
keeps every line's bytes as the accepted writes leave them and checks each
answered byte of a read against its line at the read's accept, unless a write
of that byte was accepted before the answer. The eleven ``mem_*`` unit tests
pass with it, and it checked 1.2 million read bytes in them. With the strobe
fault above, ``mem_random`` fails with 889 failures of it. The fault in which
writes do not wait for reads at HBM is not caught by it in ``mem_random``,
``mem_same_line`` and ``mem_forward``, whose slave answers those reads
before the writes land, and ``a_write_behind_read`` of ``hd_mem_chk`` fails
on it in ``mem_forward``.

