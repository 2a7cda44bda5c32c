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

* egress frames per flow, in arrival order within the flow, unchanged, with
  timestamp and mirror flag, and exactly the frames the model sends,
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
transfer. Every wait has a limit, so a block that stops taking frames fails
the test with a reason.

Every test runs in the simulator and in Verilator with assertions on, from
random initial state on a fixed seed, with the protocol checkers of the
harness bound to every port and the design's own bound checkers. The flow
table is scaled with TABLE_BUCKET_BITS (10 to 12) to keep table clears
short, and the line-rate test runs at the full 22 bits.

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
                             TABLE_BUCKET_BITS
Automaton builder            Aho-Corasick over byte classes from a pattern list; the
                             loader image of section 6.2; byte-by-byte scan with all
                             outputs of a state
Flow model                   contexts by canonical key; TCP handshake, sequencing rules
                             1 to 6 of section 3.5 with the interim rule for future
                             segments; UDP streams; stream offsets with wrap count;
                             verdict folding; untracked frames; teardown by FIN and RST
Records                      key line and state line of section 4.2, hit blocks of
                             section 5.2, alert and flow-end records of section 5.3
Counters                     every counter of section 8.2 that follows from the frames
Scoreboards                  egress per flow, hit blocks as multisets per block, events as
                             a multiset, counters, HBM records by candidate slot
Frame builder and traffic    IPv4 and IPv6, tags, TCP options, checksums; TCP connections
                             with ISN control; random flow mixes and frame-size profiles
============================ ===============================================================

2.2 Model decisions
-------------------

The specification leaves the points below open. The model takes the reading
given, and a test that meets one of them says so in its failure report.

* A segment without payload is not sequenced: it neither counts as a
  retransmission nor moves the scan point, except for its SYN or FIN.
* A SYN or SYN-ACK with payload sets the direction's ISN; its payload is not
  scanned and does not move the scan point.
* Packet and byte counts of a direction include retransmissions; a segment
  dropped by the window check changes nothing.
* The window edge of a direction is the other direction's last
  acknowledgement plus its window, shifted by its scale when both SYNs carried
  the option and the segment is not a SYN.
* A frame of a flow after its teardown may meet the closed cell or no record,
  so its outcome is not checked.
* A TCP data offset below 5 and an IPv4 IHL below 5 take 20 bytes for the
  truncation check.

2.3 Model self-test
-------------------

``ref_selftest`` checks the model against independent values:

* crc32 of "123456789" (0xCBF43926) and the RSS Toeplitz verification value
  for 66.9.149.187:2794 to 161.142.100.80:1766 (0x51CCC178),
* flow ID, Toeplitz hash and direction of every generated frame against the
  generator ``dv/tests/gen_top_cases.py``, which computes them with Python's
  zlib and its own Toeplitz and key code,
* every hit and gap alert of the generated flows against the generator's own
  byte-level Aho-Corasick scan with the sequencing rules of section 3.5,
* 20,000 scan steps of the loader image (decoded from its bytes) against the
  model's automaton,
* error class, key, buckets and fingerprint of every frame of the parser
  unit's generated cases (``parse_main`` and ``parse_mask``).

3 Tests
=======

3.1 Test list
-------------

The top-level tests are listed in the table below. Each is
``dv/top/tests/tb_<name>.sv`` and is registered in ``dv/top/tests.mk``. Unless
the table says otherwise, a test compares egress, rings, counters and HBM
records with the model.

==================== ==========================================================================
Test                 Stimulus and checks
==================== ==========================================================================
ref_selftest         model against independent values (section 2.3), no design
top_smoke            four UDP flows with one pattern of each action class, three IPv6
                     TCP connections with a literal split across two segments, one FIN
                     teardown
top_random           80 random flows (IPv4 and IPv6, tags, TCP with teardown, UDP),
                     mixed sizes, patterns in 20% of frames, egress ready 70%,
                     ingress gaps 10%
top_malformed        use case 6: every error class 1 to 12 built from live flows'
                     frames (runts, truncated headers, long headers and chains,
                     lengths, checksums, fragments, other protocols, land, TTL) with
                     ERR_DROP set for half of them, interleaved with the live flows;
                     the live flows' records show that no context was touched
top_corners          one flow's frames with gaps of 0 to 119 cycles (a frame in the
                     cycle the last reference returns), a second frame while the first
                     waits on a 350 to 400 ns context read, and two keys with equal
                     crc32 (so equal bucket1) from the generated cases
top_reset_access     a register read and an ingress frame offered in the first cycle
                     after each of three resets; the harness checkers require both to
                     be accepted at once
top_reset            three resets in mid-traffic at different depths, each followed by
                     the start-up sequence; the traffic after the last one is checked
top_rejoin           DR-1: a second frame after every gap of 0 to 259 cycles behind a
                     new UDP flow's first frame (all cycles of its insert), and a late
                     ACK after every even gap behind a FIN teardown (all cycles of the
                     delete); the table must hold exactly one record or none
top_slow_writeback   DR-2: HBM latency of 2 to 3 us while 16 flows rejoin at random gaps
top_fast_flow        DR-7: every tenth frame of IMIX traffic at 100 Gb/s belongs to one
                     flow of 1,500 B frames (about 31 Gb/s, three times the finding's
                     10 Gb/s); no ingress stall, every other flow unharmed, the fast
                     flow may lose frames at its reference cap (REF_CAP_DROPS must
                     equal its loss)
top_mem_errors       DR-8: a failed state-line write (poisoned line, two poisoned
                     reads, flow untracked) and a failed record read (frame untracked,
                     next frame finds the record); error records, MEM_ERRORS and
                     ERR_STATUS
top_split            use case 2: the generated TCP flows with each literal cut at every
                     byte position across 2 to 4 segments, interleaved with each other
                     and with 100 UDP flows, some with their data reversed
top_line_rate        use case 1 and DR-14 at TABLE_BUCKET_BITS 22: 2,048 UDP flows
                     inserted by traffic, then 3,000 frames of 64 B (every frame a
                     context miss), 1,500 IMIX frames and 150 frames of 9,000 B at
                     100 Gb/s; prints the rate taken on ingress (wire bytes with FCS,
                     preamble and gap over the arrival span) in Gb/s and Mpps, the
                     egress rate, peak outstanding reads and peak pages, and fails on any
                     ingress stall, any loss, or a taken rate below 99 Gb/s
top_retransmit       DR-3 to the requirement: a retransmission below the scan point with
                     changed bytes (TCP timestamps on both ends, the first copy with an
                     old timestamp) must raise a conflicting-overlap alert and must not
                     leave unscanned; a known issue, because the specification forwards
                     it unscanned
top_rst_ahead        an established connection with WINDOW_CHECK set and its record in
                     HBM; an RST at scan point S + 1000, then the data S to S + 999 in
                     two segments with a mirror literal split across them, RSTs below
                     the new scan point and ahead of the other direction's; the flow
                     must keep its record and the data must be scanned, then an RST at
                     exactly S + 1000 ends it with one flow-end record (reason RST)
top_reload           a UDP flow with three bytes of a four-byte literal in each
                     direction and a TCP connection with the same in one direction go
                     idle; PAUSE, STATUS.DRAINED, a second image whose state of the same
                     number completes another literal on the next byte, resume; the
                     next byte must give no hit, a fresh literal of the new image must,
                     a new flow scans with the new image, STATUS counts the load and
                     the state lines carry the load number
top_page_share       four UDP flows of 9,000 B frames at 10 Gb/s each beside 60 Gb/s of
                     benign 9,000 B frames from 200 flows (30% TCP, patterns in 20% of
                     frames), 400 frames at 100 Gb/s; ingress must never stall, every
                     benign frame must leave as the model says, the fast flows must
                     lose frames above their page share and the drop counter must
                     equal their loss
top_wb_throttle      DR-2: 12 TCP connections (IPv4 and IPv6, with and without window
                     scale); the HBM takes no request for 200 to 600 cycles at a time
                     and then opens for 10 to 60, while each of 160 data segments is
                     followed after 0 to 400 cycles by one or two pure ACKs of its flow,
                     so ACKs rejoin cells whose write-back waits for the write port;
                     the state lines must hold the latest packets, flags and window edges
top_jumbo_pages      DR-14 at TABLE_BUCKET_BITS 12: 96 UDP flows inserted by 60 B
                     frames, then 160 frames of 9,000 B at 100 Gb/s, one flow after
                     the other so that none has two frames in flight; prints peak pages
                     and the rate taken, and fails on any ingress stall or loss, a peak
                     above the store's 2,048 pages or a rate below 99 Gb/s
top_rejoin_span      DR-1 measured: the sweeps of top_rejoin in steps of one cycle (0 to
                     279) for the insert and the delete, each placed against the write
                     of the flow's key line on the HBM port; each sweep must have
                     frames on both sides of that write
==================== ==========================================================================

The page share test keeps its benign frames at 9,000 B, the size that needs
the most pages, so the run is short in frames (400) but long in time, about
290 us of arrivals and the scan of the fast flows' queued frames after them.

Use case 1 asks for 1M preloaded flows. Fingerprints are on chip, are cleared
by the table clear and cannot be preloaded, so records written into HBM by
back door would never be found. The test therefore inserts its flows by
traffic, and keeps 2,048 of them so that each phase runs in a few thousand
frames or fewer (the 9,000 B phase is 150 frames, about 110 us).

3.2 Status
----------

The table below gives the result of each top-level test in both simulators
on the RTL as committed, from one run of ``make lint test elab``. The unit
tests passed in both simulators in the same run.

==================== ==================== ===================================================
Test                 Result               Finding
==================== ==================== ===================================================
ref_selftest         pass
env_selftest         pass
top_smoke            pass
top_random           pass
top_malformed        pass
top_corners          pass
top_reset_access     pass
top_reset            pass
top_rejoin           pass
top_slow_writeback   pass
top_fast_flow        pass
top_mem_errors       pass
top_split            pass
top_rst_ahead        pass
top_reload           pass
top_page_share       pass                 108 of 160 fast frames dropped at the page share,
                                          no ingress stall, peak 1,120 pages
top_wb_throttle      pass
top_jumbo_pages      pass                 100.0 Gb/s taken, no ingress stall, peak 1,134
                                          pages
top_rejoin_span      simulator pass,      in Verilator every frame of both sweeps arrives
                     Verilator known      before the key-line write (280 of 280), so the
                     issue                test's reach check fails there
top_line_rate        fail, known issue    64 B frames that all read their context from HBM:
                                          96.7 Gb/s taken, 5,131 stall cycles; IMIX and
                                          9,000 B pass
top_retransmit       fail, known issue    no conflict alert, and the changed copy leaves
                                          unscanned
==================== ==================== ===================================================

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
======== ==================== ================================================================

4 Cover points
==============

The cover points below are the targets for the coverage run. Each names what
must be seen at least once.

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
Table                 insert, delete, insert finding its own key, relocation, table full
Memory                read error, write error, poisoned read, poison cleared by a write
Cells                 frame in the cycle of the last release, rejoin of a draining cell,
                      rejoin while the write-back waits for the write port, reference cap
                      reached, page share reached
Loader                load while drained, load refused, loader error, a flow resumed under
                      an older load number, the load number wrapping
Reset                 reset with frames in flight, access in the first cycle after reset
===================== ===========================================================================

5 Planned cases
===============

The cases below belong to parts that are not built yet, or to a top-level
test that is not written yet. Each is written down here so that its test is
ready when the part lands. The half-open replacement and rebuild rules of
section 5.3 are built and covered by the unit tests ``ftab_flood`` and
``engine_synack``, and only the top-level flood is planned.

5.1 Segment over three held frames
----------------------------------

Stimulus: a connection with its scan point at 1000 receives frames of 100 B
at 1100, 1200 and 1300, which are held, and then a legal retransmission of
1000 to 1399. A second run changes one byte of the retransmission inside each
held frame's range in turn.

Expected: the retransmission is compared with one overlapped held frame at a
time (the frame is read back, compared and its pages freed, and read again
when the lane reaches it), so the flow never waits for more than one
read-back. Every byte from 1000 to 1399 is scanned once and in order, a
literal that crosses from the retransmission into the held frames is
reported once, and the frame store returns to no pages in use. A changed byte
raises one conflicting-overlap alert and the later copy is dropped, first
arrival winning. Twelve such flows at once must leave ingress running.

5.2 Changed retransmission after a PAWS discard
-----------------------------------------------

Stimulus: as in ``top_retransmit``, with TCP timestamps on both ends. The
first copy of a range carries an old timestamp, is scanned and forwarded, and
the receiver would discard it. A second copy of the same range, wholly below
the scan point, carries a current timestamp and a literal of the drop class.
Two variants follow: a second copy equal to the first, and a changed copy
sent after the receiver's acknowledgement of the range has passed the block.

Expected: the changed copy is compared with the retained copy, raises a
conflicting-overlap alert and is dropped, and it is never forwarded unscanned.
The equal copy is forwarded and counted as a retransmission. The changed copy
after the acknowledgement, no longer retained, is dropped with an alert.
``top_retransmit`` takes these expectations when the retained copy is built.

5.3 New connections during a SYN flood
--------------------------------------

Stimulus: SYNs from random sources at line rate fill the half-open sets of a
group of real connections. The real connections run their handshakes and
data in the flood: some complete before their set turns over, some have
answered entries (SYN-ACK seen) when the flood reaches their set, and some
lose their SYN-only entry before the SYN-ACK arrives, with and without a
window-scale option on the SYN-ACK.

Expected: in a full set the oldest SYN-only entry (SYN_SENT) is replaced,
and only a set of answered handshakes (SYN_RCVD) loses its oldest entry, so
every connection whose SYN-ACK was seen in a set that still holds a SYN-only
entry completes its handshake and is inserted into HBM. A run with a set
filled by answered handshakes alone checks that its oldest one is the one
lost, and that the model decides the outcome of that connection's ACK from
the lookup rules of the specification (section 4.4). A connection whose entry was lost is
rebuilt from its SYN-ACK (the initiator's ISN is the acknowledgement minus
one, and its window scale is 14 when the SYN-ACK carries the option, else 0),
its data passes the window check and is scanned, and its record is inserted
at ESTABLISHED. No flood SYN reaches HBM, ingress never stalls, and every
real connection's hits match the model.

6 Not yet covered
=================

The items below have no top-level test yet:

* use case 3 (adversarial reassembly) and use case 4 (SYN flood), which need
  the segment store and a long run (sections 5.1 to 5.3 give their directed
  cases),
* use case 5 (flow accounting with idle expiry), because the wheel is not
  built; FIN and RST flow-end records are checked,
* DR-4, DR-5, DR-6, DR-9 to DR-13,
* the window check outside RST handling, SYN with data, ring wrap with pad
  records, table full and relocation, the alert rate limiter, interrupts, and
  the loader's refusal and error,
* a flow that stays in HBM across exactly a multiple of 256 loads, which
  resumes in its old state until the timer wheel's sweep is built,
* the tshark reconstruction of the benign streams named in the requirements.
