.. =============================================================================
.. interface.rst: ports, registers, records and ordering rules
.. =============================================================================

==========================
Hiddenite-DPI Interface
==========================

1 Description
=============

Hiddenite-DPI is an inline stateful inspection engine for one 100 Gb/s packet
stream. Frames enter on a 512-bit AXI4-Stream slave, are classified into flows,
inspected against the flow's context and a literal-pattern automaton, and leave
on a 512-bit AXI4-Stream master in per-flow order with a verdict applied. Flow
records and held segments live in HBM behind one 512-bit AXI4 master. Hits,
alerts and flow-end records go to two rings in host memory through a 128-bit
AXI4 master, and the host programs the block through an AXI4-Lite slave.

The block has one clock, ``clk`` (425 MHz), and one synchronous active-low
reset, ``rst_n``. Every output is driven from a register or from a path that
starts at a register inside the block, except where section 2 says otherwise.

This document is the specification that the RTL, the reference model and the
tests are written from. The architecture and the reasons behind it are in the
Hiddenite-DPI Architecture document.

2 Ports
=======

2.1 Clock, reset and time
-------------------------

The table below lists the global signals.

============ ===== ===== ==========================================================
Port         Dir   Width Description
============ ===== ===== ==========================================================
clk          in    1     Clock, 425 MHz
rst_n        in    1     Synchronous reset, active low, held for at least 4 cycles
time_ns      in    64    Current time in ns, same base as the ingress TUSER
irq          out   1     Level interrupt, see section 9
============ ===== ===== ==========================================================

``s_axis_rx_tready``, ``m_axis_tx_tvalid``, every valid and ready of both
masters, and ``bvalid`` and ``rvalid`` of the register slave are gated by
``rst_n`` (section 12), so each also has a path from the ``rst_n`` port. The
constraints take ``rst_n`` to arrive a fifth of the period after the clock
edge, as every other input does.

2.2 Ingress stream
------------------

The ingress port is an AXI4-Stream slave. One frame is one packet, from the
destination MAC address to the end of the payload, without the FCS. TUSER of
the first beat carries the arrival time in ns. TUSER of later beats is ignored.
TKEEP is all ones on every beat but the last, and contiguous from bit 0 on the
last beat. A beat with TKEEP all zero is a protocol error and is not supported.

================== ===== ===== ==============================================
Port               Dir   Width Description
================== ===== ===== ==============================================
s_axis_rx_tvalid   in    1     Beat valid
s_axis_rx_tready   out   1     Beat accepted when high with tvalid
s_axis_rx_tdata    in    512   Frame bytes, byte 0 in bits [7:0]
s_axis_rx_tkeep    in    64    Byte enables
s_axis_rx_tlast    in    1     Last beat of the frame
s_axis_rx_tuser    in    64    Arrival time in ns (first beat)
================== ===== ===== ==============================================

``s_axis_rx_tready`` is low only while the frame store has no page for the
next beat or the lookup queue is full. With the frame store sized as in the
architecture, neither happens at 100 Gb/s of offered load.

2.3 Egress stream
-----------------

The egress port is an AXI4-Stream master. Frames leave unmodified. TUSER
carries the ingress timestamp in bits [63:0] and the mirror flag in bit 64 on
every beat of a frame.

================== ===== ===== ==============================================
Port               Dir   Width Description
================== ===== ===== ==============================================
m_axis_tx_tvalid   out   1     Beat valid
m_axis_tx_tready   in    1     Backpressure
m_axis_tx_tdata    out   512   Frame bytes, byte 0 in bits [7:0]
m_axis_tx_tkeep    out   64    Byte enables, as on ingress
m_axis_tx_tlast    out   1     Last beat of the frame
m_axis_tx_tuser    out   65    {mirror, timestamp}
================== ===== ===== ==============================================

2.4 HBM master
--------------

``m_axi_hbm_*`` is an AXI4 master with 40-bit addresses, 512-bit data and
8-bit IDs. The signals are the AXI4 signals named in the table below, with
``m_axi_hbm_`` in front of each name. AxLOCK, AxCACHE, AxPROT, AxQOS and the
user signals are not present. AxBURST is always INCR and AxSIZE is always 6
(64 bytes).

========= ===== ======================================================
Channel   Width Signals
========= ===== ======================================================
AW        40    awvalid, awready, awid[7:0], awaddr[39:0], awlen[7:0], awsize[2:0], awburst[1:0]
W         512   wvalid, wready, wdata[511:0], wstrb[63:0], wlast
B         \-    bvalid, bready, bid[7:0], bresp[1:0]
AR        40    arvalid, arready, arid[7:0], araddr[39:0], arlen[7:0], arsize[2:0], arburst[1:0]
R         512   rvalid, rready, rid[7:0], rdata[511:0], rresp[1:0], rlast
========= ===== ======================================================

Writes are single beats of one 64-byte line with byte strobes. Reads are
bursts of one to four lines that never cross a 4 KB boundary. Bits [7:6] of a
read ID name the source (0 context, 1 table, 2 segment and retained store,
3 timer) and bits [5:0] a read slot. A write ID names a write-queue entry.
The slave may reorder responses with different IDs, across reads and across writes. RREADY and BREADY are high
whenever the block has room for the response, which it reserves before it
issues the request, so the block never stalls the slave for longer than the
response path takes to drain. A response of SLVERR or DECERR is an error
(section 11).

2.5 Host master
---------------

``m_axi_host_*`` is an AXI4 master with 64-bit addresses, 128-bit data and
4-bit IDs, with the same signal set as the HBM master. It writes the two rings
and their producer indices and reads the automaton image. Writes use bursts of
up to 16 beats that never cross a 4 KB boundary.

2.6 Register slave
------------------

``s_axil_csr_*`` is an AXI4-Lite slave with 12-bit byte addresses and 32-bit
data: awvalid, awready, awaddr, wvalid, wready, wdata, wstrb, bvalid, bready,
bresp, arvalid, arready, araddr, rvalid, rready, rdata and rresp. Accesses must
be 32-bit aligned. A read of an unmapped address returns zero with OKAY. A
write to an unmapped or read-only address is ignored with OKAY. WSTRB is
honoured per byte.

3 Frame handling
================

3.1 Parsing
-----------

Every frame is parsed as Ethernet with up to two VLAN tags (TPID 0x8100 or
0x88A8, outer tag first), then IPv4 (with options) or IPv6 (with up to two
extension headers among hop-by-hop, routing and destination options), then TCP
(with options) or UDP. The parser checks the items of the table below and
assigns the first error class that applies, in the order of the table.

===== ============ ===================================================================
Class Name         Condition
===== ============ ===================================================================
1     RUNT         frame shorter than 60 bytes
9     NON_IP       EtherType after the tags is neither 0x0800 nor 0x86DD, or the IP
                   version field does not match the EtherType
2     TRUNCATED    the frame ends inside the Ethernet, VLAN, IP, extension or L4 header
6     HDR_LONG     the L4 payload starts at byte 256 of the frame or later
7     EXT_CHAIN    more than two IPv6 extension headers before the L4 header
3     LENGTH       IP total length (IPv4) or payload length (IPv6) exceeds the frame,
                   IPv4 IHL or TCP data offset below 5, a header that runs past the
                   IP end, a UDP length other than the IP payload length, or a
                   frame longer than 9,728 bytes
4     IP_CSUM      IPv4 header checksum is wrong
11    FRAGMENT     IPv4 MF set or fragment offset not zero, or an IPv6 fragment header
10    NON_FLOW     IP protocol is neither TCP (6) nor UDP (17)
5     L4_CSUM      TCP or UDP checksum is wrong (UDP checksum 0 over IPv4 means none)
8     LAND         source and destination address and port are equal
12    TTL          IPv4 TTL or IPv6 hop limit below MIN_TTL
===== ============ ===================================================================

An IHL or a TCP data offset below 5 ends the header walk there, so such a
frame is LENGTH, not TRUNCATED. A fragment, or a frame with more than two
extension headers, is not checked for its L4 header (TRUNCATED, HDR_LONG,
LENGTH and L4_CSUM).

The IP payload ends where the IP length field says. Bytes after it (Ethernet
padding) are carried to egress but are not part of the payload or the
checksum. The pseudo-header of an IPv6 frame takes the final destination (RFC
8200, section 8.1): when a routing header whose Segments Left is not zero and
whose Hdr Ext Len is at least 2 is among the extension headers, it is the last
16 bytes of that header, else the destination address of the IPv6 header. The
canonical key keeps the IPv6 header's destination address. A frame with an
error class goes to the bypass path (section 3.4).

3.2 Canonical key and flow ID
-----------------------------

The canonical key is a 41-byte string. Its fields, in byte order, are given in
the table below. Multi-byte fields are in network byte order.

======= ======= =================================================================
Bytes   Field   Content
======= ======= =================================================================
0       version 4 or 6
1-16    addr_lo the low endpoint's address; IPv4 in bytes 13-16, bytes 1-12 zero
17-32   addr_hi the high endpoint's address, same layout
33-34   port_lo the low endpoint's port
35-36   port_hi the high endpoint's port
37      proto   6 or 17
38-40   vlans   outer VLAN ID in the upper 12 bits, inner VLAN ID in the lower 12
======= ======= =================================================================

A field whose FIELD_MASK bit is clear is zero in the key (bit 0 addresses,
bit 1 ports, bit 2 protocol, bit 3 outer VLAN ID, bit 4 inner VLAN ID; a
missing tag gives VLAN ID 0). With bit 2 clear, TCP and UDP frames of one
endpoint pair share a context, and their verdicts and scanning are
undefined. The endpoints are then ordered: the pair
(address, port) of the source and of the destination are compared as 144-bit
unsigned numbers (address in the upper 128 bits), and the smaller is the low
endpoint. When the two are equal, the source is the low endpoint. The
packet's direction bit is 0 when its source is the low endpoint
and 1 otherwise. Both directions of a connection give the same key.

The flow ID is the CRC-32 of the 41 key bytes as computed by zlib's ``crc32``
(reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion).

The Toeplitz hash T is the 32-bit RSS Toeplitz hash of the 41 key bytes under
the 384-bit secret held in TOEPLITZ_KEY. Secret bit 0 is the most significant
bit of TOEPLITZ_KEY word 0's byte 3 (the first secret byte is
``TOEPLITZ_KEY0[31:24]``), and words follow in order. For each key bit i
(bit 7 of byte 0 first) that is one, the 32 secret bits i to i+31 are XORed
into T.

The two bucket choices and the fingerprint are

* bucket1 = flow ID bits [21:0],
* bucket2 = T bits [21:0],
* fingerprint = T bits [31:28], with the value 0 replaced by 8.

3.3 Flow processing
-------------------

A frame without an error class belongs to a flow. Its context is found as
described in section 4, the TCP sequencer and the scanner run on it, and it
leaves with a verdict:

* FORWARD: sent unchanged with the mirror flag clear.
* MIRROR: sent unchanged with the mirror flag set.
* DROP: not sent.

A flow's verdict starts as FORWARD. Each pattern has an action class (none,
mirror or drop). When a task's scanned bytes complete a match, the flow's
verdict becomes the largest of its verdict and the match's action class, in
the order FORWARD < MIRROR < DROP, and the frame that completes the match
already carries the new verdict. A verdict never decreases during a residency
or across write-back. Scanning continues whatever the verdict.

Frames of one flow leave in their arrival order, except frames that are
dropped and held segments, which leave when they are read back. Frames of
different flows may leave in any order.

3.4 Bypass
----------

A frame with an error class never touches a context. It is forwarded, or
dropped when its bit in ERR_DROP is set, and counted in its class counter.
Bypass frames and flow frames interleave at egress at frame boundaries.
While CTRL.ENABLE is clear, every frame takes the bypass path with the
action of POLICY.DISABLED_DROP and is counted as a bypass frame. A change of
ERR_DROP or POLICY.DISABLED_DROP applies to frames that end after the write,
and frames already inside may take either value.

3.5 TCP sequencing
------------------

For each direction the context holds the next expected sequence number, the
scan point, and the acknowledgement point, the highest acknowledgement of the
direction's bytes carried by a forwarded segment of the other direction.
Sequence numbers are compared by their signed 32-bit difference, so they wrap
at 2^32. The SYN-ACK rule below is applied before rule 1. The rules, applied
in this order to the segment's sequence range [seq, seq + payload length),
are:

1. Acknowledgement ahead. A segment with ACK whose acknowledgement lies above
   the other direction's scan point, once that direction's ISN is known, is
   dropped, counted in ACK_AHEAD_DROPS, and changes no state.
2. Window. When POLICY.WINDOW_CHECK is set, a segment whose range is not
   inside [scan point - 2^30, window edge] of its direction is out of window.
   It is dropped, counted, and changes no state. The window edge of a
   direction is its acknowledgement point plus the window that the other
   direction last advertised, shifted by the other direction's window scale.
   A direction is checked once the other direction's ISN is known.
3. RST. An RST whose sequence number equals the scan point of its direction
   tears the flow down (section 7), as RFC 5961 does. Any other RST that
   passes rules 1 and 2 is forwarded and changes nothing but the direction's
   packet and flag counts. It has no counter of its own.
4. Stripped. A segment with payload that starts below the acknowledgement
   point, or a one-byte segment at the scan point less one (a keep-alive
   probe), is forwarded with its payload removed (section 3.7) and counted in
   STRIPPED. It changes no state of its own direction, and its FIN is
   ignored.
5. Compared. The bytes of any other segment below the scan point are compared
   with the retained copy before anything else is done with the segment. A
   segment with payload that ends at or below the scan point and is not
   dropped by the comparison is forwarded unscanned and counted in
   RETRANSMIT.
6. In order. A segment with seq at or below the scan point and end above it
   is in order. Its bytes from the scan point on are appended to the retained
   copy and scanned, and the scan point moves to its end.
7. Above the scan point. A segment with payload that starts above the scan
   point, or a FIN without payload above it, is offered to the segment store
   with its FIN. A held segment is forwarded only when it is read back. Its
   task completes without releasing the frame, the state line takes the
   holder index, and the scan point stays. Held bytes without a gap form a
   run. A segment that the store refuses for its holes, bytes, share (room
   for copies and for walks of a run included) or holder table is dropped
   and counted in HELD_DROPS. The store can't check the overlap of a segment
   that overlaps or abuts more than two runs of its direction, or that
   overlaps a run of more than 64 held segments. Such a segment is dropped
   with an unchecked-overlap alert. A segment dropped either way changes no
   state.
   A parked context (state line bit 503) and a flow in a handshake state
   (NEW, SYN_SENT or SYN_RCVD) hold no segments. Such a segment is dropped
   without asking the store, counted in PARKED_DROPS for a parked context
   and in EARLY_DATA_DROPS otherwise, and changes no state.
8. FIN takes effect when the scan point passes it. A FIN at the scan point
   takes effect also on a segment that rule 5 forwards. SYN and FIN each take
   one sequence number.

The outcomes of a comparison or an append, and the counters of the drops
they cause, are those of the Hiddenite-DPI Architecture, section 7.1. A
segment dropped by any rule changes no state, its acknowledgement included.
The acknowledgement of a forwarded segment, whole or stripped, and of a held
one, moves the other direction's acknowledgement point when it lies above
it, and its window becomes that direction's window. The window of a SYN-ACK
is stored divided by the scale that the SYN-ACK announces, rounded up,
because it is not scaled itself. Scaling is off in both directions when the
SYN-ACK carries no window scale option. Otherwise each direction uses the
scale that its own SYN or SYN-ACK announced.

An in-order segment of a flow that holds segments is offered to the store
after its append to the retained copy and before it is scanned. One that the
retained store refuses is dropped before the segment store is asked, so its
held frames stay held. When its bytes differ from held bytes, it is dropped
with a conflict alert and changes no state, except that its direction's
retained span is emptied at the scan point when the append had reached a new
retained page (Hiddenite-DPI Architecture, section 7.1). Otherwise it is
scanned, and the held frames that the scan point reaches are read back and
scanned in sequence order, each from the scan point on, with the same automaton state. Each
read-back frame is forwarded with the flow's verdict after its own scan.
Held frames that overlap are compared with each other as they are read back,
each with the kept frames below it that the store still holds back, at most
two (Hiddenite-DPI Architecture, section 7.2), and of two that differ the
one that arrived later is dropped with a conflict alert. Read-back frames are
scanned, forwarded and dropped in sequence order, so the alert of a dropped
frame follows the kept frames that start below it. A skipped range moves the scan point to its end and returns the
direction's automaton to the root without an alert of its own. The frame of
the segment that started the reads completes after the last read-back frame,
with the flow's verdict at that point.
An eviction of the flow's held segments is delivered in the same way. A flow
that is torn down or becomes untracked while it holds segments has them read
back the same way before its task completes. So has a TCP flow whose insert
is refused or finds no place while it holds segments (section 4.5).

Frames of a closed flow take its verdict unscanned, without these rules.
When a flow is
torn down or becomes untracked, the engine releases the retained span of
each direction.

A flow in a handshake state neither holds segments nor retains bytes, so a
SYN flood takes no room in either store. The payload of a SYN or SYN-ACK,
first or repeated, is neither scanned nor retained and does not move the
scan point, which stays at the ISN plus one. Each such frame raises a
SYN-data alert and is counted in SYN_DATA. When POLICY.SYN_DATA_VERDICT is
drop, the frame is dropped and changes no state. Otherwise it is forwarded
with its payload removed (section 3.7) and that verdict as its floor, and
the context takes it as the same segment without payload. It is not counted
in STRIPPED. A Fast Open client sends the removed bytes again once the
handshake completes, at its ISN plus one, and they are scanned and retained
in order. The in-order bytes of a segment after which the flow is still in
a handshake state are scanned but not retained, so the acknowledgement point
follows the scan point over them.

A SYN-ACK of the responder in SYN_SENT or SYN_RCVD whose acknowledgement is
exactly the initiator's ISN plus one sets the responder's ISN, scan point
(the ISN plus one) and wrap count. A later one with another ISN sets them
again, because the initiator answers the last SYN-ACK it receives. A
repeated one with the ISN already held leaves them, so responder bytes
scanned after the first are not scanned again when they are resent. Its
window and window scale are taken as for the first SYN-ACK, and the flow is
then in SYN_RCVD. The handshake completes only on a segment of the
initiator (section 4.4), and a responder segment with the same numbers
leaves the flow in SYN_RCVD. A
SYN-ACK in SYN_SENT or SYN_RCVD whose acknowledgement is any other value,
above or below the initiator's ISN plus one, is dropped with a
SYN-ACK-acknowledgement alert, counted in SYNACK_DROPS, and changes no
state, because the responder can't have received the removed payload
through the block.

A SYN-ACK that starts a context without its SYN (section 4.5) sets the
initiator's ISN to its acknowledgement minus one. The initiator's window scale
is then unknown and is taken as 14 when the SYN-ACK carries the window scale
option, and as 0 otherwise, so the window check can't drop the responder's
data for a window that the initiator has really opened.

UDP payloads are scanned as one stream per direction in arrival order.

3.6 Stream offsets
------------------

The stream offset of a byte is its distance from the first byte of its
direction's stream. For TCP, offset 0 is the byte after the ISN. For UDP,
offset 0 is the first payload byte that the flow's context saw. Offsets are
64 bits: the context keeps a 12-bit wrap count that counts passes of the
32-bit offset through zero, so an offset wraps after 2^44 bytes.

3.7 Payload removal
-------------------

A frame whose release carries the strip bit is sent with its TCP payload
removed. The bit is set by the engine under the retained-copy rules of
section 3.5 and of the Hiddenite-DPI Architecture, section 7.1, and for the
payload of a SYN or SYN-ACK that POLICY.SYN_DATA_VERDICT does not drop. A stripped
segment is sent with the sequence number, acknowledgement number, flags,
window and options that it arrived with. Its frame ends after the TCP
header and is padded with zero bytes to 60 bytes when shorter. Let P be the
L4 payload length of the frame (the IP length less the headers, so Ethernet
padding is not payload). The fields of the table below are rewritten.

=================== =============================================================
Field               New value
=================== =============================================================
IPv4 total length   old value minus P
IPv4 checksum       recomputed for the new total length
IPv6 payload length old value minus P
TCP checksum        recomputed over the pseudo-header with the new TCP length
                    and the TCP header alone
=================== =============================================================

Every checksum is the one a sender computes, so it equals a recomputation by
any TCP/IP stack. VLAN tags and IPv6 extension headers are kept unchanged.
The strip applies only to TCP frames. A frame whose descriptor is not TCP is
sent unchanged.

4 Flow table
============

4.1 HBM map
-----------

The HBM holds three regions, each at a base address register (section 8).
The table region holds 8M slots of 128 bytes (1 GB). Slot s is at
TABLE_BASE + 128 s. Bucket b holds slots 2b and 2b + 1. The segment region
holds SEGMENT_CHUNKS chunks of 256 bytes, at most 256K (64 MB), and chunk c
is at SEGMENT_BASE + 256 c. The timer region holds the timer
wheel's entry blocks. The base addresses must be 256-byte aligned and the
regions must not overlap.

The register TABLE_BUCKETS (reset value 22) sets the number of buckets in use
to 2^TABLE_BUCKETS, from 2^10 to 2^22, and a smaller table takes less HBM and
clears faster. Bucket1 and bucket2 then take that many low bits of the flow ID
and of T. Software writes TABLE_BUCKETS while CTRL.ENABLE is clear and before
a table clear. A change at any other time leaves the table's contents
undefined until the next table clear.

The register SEGMENT_CHUNKS (reset value 262,144) sets the chunks of the
segment region in use, from 256 to 262,144 in whole words of 64 chunks. Its
low six bits read as zero, and a value outside the range is clamped. The
store starts an eviction when its free chunks, counting the chunks of the
evictions in progress, fall below SEGMENT_WATERMARK (reset value 16,384, 0
to 262,144, 0 turns eviction at the watermark off). Software writes
SEGMENT_CHUNKS while the segment store holds nothing, for example after reset
and before CTRL.ENABLE is set. A region made smaller while chunks above it
are held counts those chunks as taken until they are freed.

4.2 Record format
-----------------

A record has two 64-byte lines. Line 0, the key line, is written when the
flow is inserted. Line 1, the state line, is written at every write-back.
Every field is a little-endian integer within its line; a field of N bytes at
byte offset k holds its least significant byte at k. The key is stored as a
41-byte integer whose most significant byte is key byte 0, so key byte j sits
at line byte 54 - j.

The key line is given in the table below.

=========== ====== ===================================================================
Bytes       Bits   Field
=========== ====== ===================================================================
0-1         8:0    timer stamp of the flow's live wheel entry (section 7.2)
0-1         15     timer valid
2-9         63:0   created, the timestamp of the flow's first frame in ns
10-13       31:0   flow ID
14-54       327:0  canonical key
55-62       63:0   hashes: bucket2 in bits [21:0], bucket1 in [43:22], fingerprint
                   in [47:44], zero in [63:48]
63          0      valid: the slot holds a flow
=========== ====== ===================================================================

The hashes let relocation and tasks by slot find a record's buckets without
hashing its key again. The hd_ftab unit writes the whole key line, bytes 0
and 1 with the stamp that hd_age gives it (section 7.2), and hd_age never
writes the key line.

The state line holds the fields of the table below. The per-direction block
of 220 bits (table after) appears twice, direction 0 in bits [219:0] and
direction 1 in bits [439:220].

=========== ===================================================================
Bits        Field
=========== ===================================================================
219:0       direction 0 block
439:220     direction 1 block
447:440     load number, STATUS.LOAD_NUMBER at the last write-back (section 10.2)
487:448     last time, bits [49:10] of the timestamp of the last frame in ns
501:488     holder index of the flow's held segments, zero when not valid
502         holder valid
503         parked: the context waits in the half-open table for its insert
504         reread done
505         untracked
507:506     verdict (0 forward, 1 mirror, 2 drop)
511:508     flow state (table of section 4.3)
=========== ===================================================================

The per-direction block is given in the table below. Retainer and page 0 are
never used, so 0 means none.

=========== ===================================================================
Bits        Field
=========== ===================================================================
31:0        next sequence number (the scan point)
63:32       ISN (for UDP 0xFFFFFFFF)
75:64       stream offset wrap count
87:76       automaton state
103:88      window, the other direction's last advertised window
107:104     window scale
139:108     packets
147:140     TCP flags seen (OR of every segment's flags)
148         RST seen
149         FIN acknowledged
150         FIN seen
151         ISN valid
171:152     retainer of the retained span
191:172     retained page that holds the last byte below the scan point
211:192     acknowledgement distance, the scan point less the acknowledgement
            point
219:212     acknowledgement tick, bits [11:4] of the wheel position when the
            acknowledgement point last moved or the span became non-empty
=========== ===================================================================

The byte count of a direction in a flow-end record is the stream offset of
its scan point, less one once its FIN has taken effect. The last time of a
flow-end record is the latest time, at or before the record's own time, whose
bits [49:10] equal the stored field.

4.3 Flow states
---------------

The flow states are listed in the table below.

===== ============ ============================================================
Value Name         Meaning
===== ============ ============================================================
0     NEW          fresh context, no packet processed yet
1     UDP          UDP flow
2     SYN_SENT     initiator's SYN seen
3     SYN_RCVD     responder's SYN-ACK seen
4     ESTABLISHED  handshake complete, or picked up in mid-stream from HBM
5     FIN_WAIT     FIN seen in one direction
6     CLOSING      FIN seen in both directions, last ACK awaited
7     CLOSED       torn down; the record is deleted at write-back
8     UNTRACKED    the flow has no record (table full or memory error)
===== ============ ============================================================

4.4 Lookup
----------

The context of a frame is looked for in this order: the engines' cells, the
half-open table, HBM. A TCP SYN or SYN-ACK that is found in neither the cells
nor the half-open table gets a fresh context without reading HBM. Any other
frame reads the flow's candidate slots: the fingerprints of the four slots of
its two buckets are held on chip, and every slot whose fingerprint matches is
read. The slot whose key line is valid and holds the frame's full key is the
flow's record. Two keys with equal flow ID share bucket1 and are told apart
by the full key, so a flow ID alias is never a hit. A TCP frame that finds no
record and is not part of a handshake is untracked. Frames of an untracked
flow take POLICY.UNTRACKED_VERDICT, or the verdict their context holds when
that is higher, and are not scanned. A UDP frame that finds no record starts
a new flow.

When a frame that is not a SYN joins a cell that a SYN or SYN-ACK opened
without reading HBM, the flow's record is read, and that frame waits for it.
If the frame completes the handshake of the cell's context (it comes from
the initiator, its acknowledgement is the responder's ISN plus one and its
sequence number the initiator's ISN plus one), the cell's context wins. The old record then gets
one flow-end record with reason reuse, and the new context takes its slot.
The key line's created is rewritten with the new context's, the timestamp
of its first frame, at the context's next write-back.
Otherwise the HBM record replaces the cell's context and a half-open-lost
alert is raised.

4.5 Insert, delete and capacity
-------------------------------

A context is written back when its cell's last reference returns. A context
whose handshake is incomplete goes to the half-open table (32K entries as 8K
sets of four ways, the set chosen by flow ID bits [12:0]). An entry holds
the whole record, both lines, so a context taken from the table resumes with
every field. When the set is full, the oldest entry in state SYN_SENT is
replaced, or else the oldest other entry in a handshake state. A SYN-ACK that finds
no entry starts a context from its own fields, which give both initial
sequence numbers. A context that has a slot rewrites its state
line. A context without a slot (a new UDP flow, a TCP flow that reached
ESTABLISHED) is inserted: it takes a free slot among its four candidates, or
the slot that already holds its key. When all four are taken, up to four
relocation moves make room (Architecture, section 5). An insert that finds no
place raises a table-full event and leaves the flow without a record. A TCP
flow then becomes untracked at once, its frames that join the resident
context included, and its held segments and retained spans are released
(Architecture, section 5.3). A TCP frame of it that finds no resident
context is untracked too (section 4.4).
A UDP flow that found no place has no record, so a later frame that finds no
resident context starts it again as a new flow, which raises another
table-full event if it again finds no place. A CLOSED context is deleted: its slot's fingerprint and key line valid bit are cleared. Records
are never evicted to make room.

Write-backs that change slots are taken at one every two cycles, and
relocations run beside them. An insert that finds the insert queue full for
three cycles is refused, or for 1,023 cycles while the queue waits for a
relocation, so that a relocation under light load refuses nothing. It raises
no event and is counted in REFUSED_INSERTS instead of TABLE_FULL. A refused
UDP flow stays without a record, and the next write-back of its context
inserts it again.

A refused TCP context is parked in its half-open set: it is written there
whole, in its own state, with bit 503 of its state line set. If the flow
holds segments, they are first read back and sent in order with one
eviction record of reason 3, as for a teardown, and the parked context
holds none. A full set replaces only ways in a handshake
state (NEW, SYN_SENT, SYN_RCVD), and a set whose four ways are all parked
refuses the new context and counts it in PARK_REFUSED. The flow table
retries parked contexts in the order they were parked, one control task of
kind RETRY (6) for each, whenever no insert has been refused for 1,024
cycles, and at most one in 16 cycles. The task takes the flow's cell like a
frame and changes no field, and the cell's write-back inserts the context
again. An insert that is taken clears bit 503 in the state line it writes
and removes the half-open entry. A frame of a parked flow finds the parked
context in the half-open table like any half-open context.

A half-open entry in a handshake state whose last time is older than
TIMEOUT_CLOSED (section 7.2) is removed, without a flow-end record, and
parked entries are not aged. The table is swept one set per cycle in which
no lookup or write uses it, so a pass over the 8K sets takes 8K free cycles.
The current time of the sweep is ``time_ns``. A set written or looked up
while the sweep is reading it keeps its entries until the next pass. A
TIMEOUT_CLOSED of 0 turns the removal off. For three passes after every
load, the sweep also brings every entry whose load number differs from
STATUS.LOAD_NUMBER to the current number, with the automaton state of both
directions at the root (section 10.2).

5 Host records
==============

5.1 Rings
---------

Each ring is a power-of-two array of bytes in host memory at its base
address. The block writes records at its producer offset and then writes the
new producer offset, a 32-bit byte offset, to the ring's producer address.
Producer updates are coalesced: one is written when no further record is
waiting, after 8 records, and before the block stalls on a full ring. A ring
must be at least 4 KB, and its base 16-byte aligned.
Software writes its consumer byte offset to the ring's CONS register. A record of
L bytes is written only while at least 2L bytes are free, and a ring without
that room backpressures its sources. Records never
wrap around the end of a ring: when the next record doesn't fit before the
end, the block fills the rest with a pad record and starts at offset 0. A pad
record is the rest of the ring, 16 bytes or more, starting with the marker
0x4850 and zero entries (hit ring) or kind 0 (event ring). A producer write
answered with an error is not repeated, and the next producer write
publishes its records.

5.2 Hit blocks
--------------

The hit ring holds one block per task that produced hits (a task with more
than 64 hits writes further blocks of up to 64 entries, with flag bit 0 set).
A block is a 32-byte header followed by 4-byte entries, padded with zero
entries to a multiple of 16 bytes. The header is given in the table below.

======= =============================================================
Bytes   Field
======= =============================================================
0-1     marker 0x4842
2-3     number of entries in this block
4       direction (0 or 1)
5       flags: bit 0 continuation block
6-7     engine index
8-11    slot, or 0xFFFFFFFF when the flow has no slot
12-15   flow ID
16-23   base offset: stream offset of the task's first scanned byte
24-31   frame timestamp
======= =============================================================

Each entry holds the pattern ID in bits [31:23] and in bits [22:0] the
offset of the match's last byte from the base offset. Every occurrence of a
pattern in a direction's byte stream is reported exactly once, at the stream
offset of its last byte. The ring carries the hit density of about one hit
per 7 payload bytes at 100 Gb/s; above it the scanners stall and ingress
backpressure follows.

5.3 Event records
-----------------

The event ring holds 128-byte records. Every record starts with the header of
the table below.

======= =============================================================
Bytes   Field
======= =============================================================
0       kind: 1 alert, 2 eviction, 3 table full, 4 flow end, 5 error, 6 release
1       reason (tables below)
2-3     flags: bit 0 direction
4-7     count: alerts suppressed before this one (alerts only)
8-11    slot, or 0xFFFFFFFF
12-15   flow ID
16-23   time in ns
======= =============================================================

Alert reasons: 1 conflicting overlap, 2 unchecked overlap, 3 SYN with data,
4 half-open context lost, 5 retained copy unreadable (the compared range is
forwarded), 6 SYN-ACK acknowledging more than the initiator's ISN plus one.
An alert's body holds, from byte 24, the sequence length (4 bytes), the
sequence number (4 bytes), the direction (1 byte) and the key (41 bytes).
The sequence length of a SYN-data alert is the payload length.

Flow-end reasons: 1 FIN, 2 RST, 3 expiry, 4 reuse. A flow-end body holds, from
byte 24, direction 0's and then direction 1's counts (16 bytes each: spare 3,
TCP flags 1, bytes 8, packets 4, from the lowest address up as
spare[23:0], flags, bytes, packets in a little-endian 128-bit field), the
last time (8), the first time (8) and the key (41).

The segment store raises exactly one eviction record each time it gives up
the held segments of a flow. The reason is 2 when the flow was chosen as the
largest holder below the watermark, 3 when the flow was released (teardown,
untracked flow, or an insert that was refused or found no place) and 5 when
the task found the flow gone, in which case nothing was delivered. A victim
whose held segments were released before its task ran has only the record of
that release (reason 3), and its task writes none. The largest holder
is the flow whose held frames take the most 256-byte chunks, a holder of
4,096 chunks or more counting as 4,096. Among holders of the same count, the
one whose count changed last is chosen first. The store chooses as many
victims at once as the chunks below the watermark need, up to 12 evictions
in progress, and counts a victim's chunks as free from its choice until as
many chunks have been freed after its drain. The count field gives the chunks freed, and
the flags are zero. The store also raises one eviction record of reason 4 for
each held frame lost to a failed chunk write or read-back. Its only range is
the part of the frame's range above the scan point, its count is zero, and
the lost frame is counted in DROP_FRAMES. An eviction body holds, from byte 24, eight skipped ranges
of 8 bytes each: start sequence (4), length (3) and a byte whose bit 6 is the
direction and bit 7 marks the range valid. Unused ranges are zero. The
eviction record and the evicted flow's delivered frames may leave in either
order.

An eviction takes effect where its task runs in the flow's order of frames.
A segment of the flow before that point is handled as for any holding flow,
so one held then is delivered by the eviction and counted in its record. A
segment after it meets the scan points that the eviction left and a flow
that holds nothing.

The retained store writes exactly one release record each time RETAIN_AGE
releases the retained span of a direction (Hiddenite-DPI Architecture,
section 7.1). The reason is 1, bit 0 of the flags is the direction, and the
slot and flow ID are those of the flow's timer entry. A release body holds,
from byte 24, the acknowledgement point before the release (4 bytes), the
scan point, which counts a FIN that took effect (4 bytes), and the number of
pages freed (2 bytes). A span freed
because its flow's record was deleted gives no record.

Table-full and error records have the header only, with a count of zero. Error reasons: 1 HBM read
error (also a read of a poisoned address), 2 HBM write error, 4 host error,
5 and 6 timer region errors (section 7.3).

Hits, evictions, flow-end and release records are lossless. Alerts pass a
rate limiter, a token bucket that holds at most 16 tokens and is full after
reset. The bucket gains ALERT_RATE tokens per millisecond of the time base,
one every 1,000,000 / ALERT_RATE ns, and a token that would exceed 16 is lost.
The bucket counts each cycle's step of time_ns modulo 16 ns, so it keeps its
rate only while time_ns advances less than 16 ns a cycle.
An alert that finds a token takes it and is written. An alert that finds
none is suppressed and counted in ALERTS_DROPPED and in the count field of
the next alert record that passes. Alerts reach the limiter at up to one a
cycle, and a burst of 16 passed alerts is queued without holding its
sources. The ring writes an event record in 11 cycles or more, so an
ALERT_RATE above 38,000 can let a flood of alerts hold their sources and
ingress behind them.

6 Automaton
===========

6.1 Scanning
------------

Every engine holds the same automaton of up to 4,096 states over 32 byte
classes. A 256-entry class map turns each byte into its class, and the
transition table gives the next state for each state and class. State 0 is
the root. Each state has a list of pattern IDs, the patterns that end at that
state. Each of the up to 512 patterns has an action class. Each direction of a
flow keeps its automaton state in the context, so a pattern split across
segments is found. A state with several outputs reports all of them.

6.2 Image format
----------------

The loader reads the image from host memory at LOAD_ADDR, which must be
16-byte aligned. All fields are little-endian. A wrong magic number, S outside
1 to 4,096 or E above 4,096 ends the load with a loader error. The layout is given in the table below.

========= =========== ==============================================================
Offset    Size        Content
========= =========== ==============================================================
0         4           magic 0x43414448 ("HDAC")
4         4           number of states S (1 to 4,096)
8         4           number of output entries E (0 to 4,096)
12        52          reserved, zero
64        256         class map: byte b holds the class of byte value b (0 to 31)
320       512         action class of each pattern: 0 none, 1 mirror, 2 drop
1024      4 S         output index of each state: bits [15:0] first entry, bits [27:16]
                      number of entries
17408     2 E         output entries: pattern ID in bits [8:0]
32768     64 S        transitions: 2 bytes per state and class, at 32768 + 64 s + 2 c,
                      next state in bits [11:0]
========= =========== ==============================================================

Until the first load completes, the scanners report no hits.

7 Teardown, aging and accounting
================================

7.1 Flow-end records
--------------------

An RST at the scan point of its direction (section 3.5), or a FIN in each
direction, each acknowledged by the other direction, makes the flow CLOSED.
At its write-back the record is deleted and exactly one flow-end
record is written (section 5.3). Idle expiry (section 7.2) produces the same
record with reason expiry, and a reuse (section 4.4) with reason reuse, for
the old record. A flow gets exactly one flow-end record, whichever of these
comes first. Half-open flows produce no flow-end record. An RST that is not
at the scan point leaves the record in place, and the record is then removed
by idle expiry. A record deleted after a failed read (section 11) gets no
flow-end record.

The fields of a flow-end record are taken from the flow's record as listed
in the table below.

=============== =================================================================
Field           Value
=============== =================================================================
reason          1 FIN, 2 RST, 3 expiry, 4 reuse
slot            the slot the record occupied, or 0xFFFFFFFF for a flow never inserted
flow ID, key    the key line
first time      created, the timestamp of the flow's first frame
last time       the timestamp of the flow's last frame, not counting an RST off the scan point
counts          per direction the payload bytes (section 4.2), and the packets and
                OR of the TCP flags of the direction's segments that were forwarded
                whole or held. Segments stripped by rule 4 of section 3.5 and dropped
                segments are not counted.
time            the value of ``time_ns`` when the record is formed
=============== =================================================================

7.2 Timer wheel
---------------

The timer wheel has 4,096 ticks. Its position P advances by one tick every
TICK_NS nanoseconds of ``time_ns``, and every advance fires the new tick. A
TICK_NS of 0 stops the wheel, and the first advance after TICK_NS becomes
nonzero comes TICK_NS after the write. A tick fires only when the walks of
both chains of its list (section 7.3) can start, with at most eight chains
walked at once. A late tick fires as soon as they can, and the ticks after it
keep their times, so a backlog delays ticks and never skips one. A change of
TICK_NS between nonzero values takes effect after the next advance.

Every flow in HBM has one live wheel entry, which holds its slot, flow ID and
stamp and sits in the list of one tick. The key line's timer field (bytes 0
and 1) holds the stamp of the live entry in bits [8:0] and a valid bit in bit
15. The stamp is bits [8:0] of P when the flow table writes the key line of
an insert or of a move (a relocation), and the slot notice of that write
carries it to the wheel. An insert's entry is placed by the timeout of the
record's state, counted from the end of the 1,024 ns unit in which its
notice is taken. A move's entry is
placed at tick P + 1. The entry at the old slot is left in place and is
dropped when it fires.

The horizon H bounds how far ahead an entry is placed. It is WHEEL_HORIZON,
and while RETAIN_AGE is nonzero at most 16 RETAIN_AGE - 15. Software sets
WHEEL_HORIZON to at most 0.32 s (320,000,000 / TICK_NS ticks), which sizes
the timer region for the stale entries of the highest close rate (section
7.3). A larger value is obeyed. Stale entries then stay longer than the
region is sized for, and an entry that finds no block is lost and counted.

When a tick fires, every entry of its list is visited: the record of its slot
is read (both lines). The outcomes are given in the table below, in order of
precedence. The deadline of a flow is its last time plus 1,024 times the
timeout of its state.

====================================================== ===========================================
Record found                                           Outcome
====================================================== ===========================================
key line not valid, another flow ID, timer field not   stale, the entry is dropped
valid or holding another stamp
the slot changed owner (insert, move or delete) while  the entry is dropped, because the change
the entry was being visited                            placed the new owner's entry
deadline at or before the visit's time                 expiry task, and the entry waits for its result
load number not the current one (section 7.4)          renumber task, and the entry waits for its result
otherwise                                              the entry is placed at the tick of the
                                                       deadline, or of the age of a retained span,
                                                       with its stamp
====================================================== ===========================================

The tick of a deadline D is P + n, where n is the smallest whole number for
which the fire time of tick P + n is at or after D, bounded to 1 to H. The
fire time of P + n is the fire time of P plus n TICK_NS. A flow whose timeout
is longer than H ticks is visited and placed again every H ticks. A flow is
read at the timeout of the state its record held at the last visit, so a
FIN that moves an ESTABLISHED flow to the closing timeout takes effect at its
next visit, at most H ticks later.

The timeouts of the flow states are given in the table below, in units of
1,024 ns.

==================================== ================
Flow state                           Timeout register
==================================== ================
ESTABLISHED                          TIMEOUT_EST
FIN_WAIT, CLOSING                    TIMEOUT_CLOSING
CLOSED, NEW, SYN_SENT, SYN_RCVD      TIMEOUT_CLOSED
UDP                                  TIMEOUT_UDP
==================================== ================

An expiry or renumber task reads the record's key line again and checks its
flow ID. It then takes the flow's cell like a frame and runs in lookup
order, after every frame of the flow that was looked up before it. An
expiry task compares the cell's own context with its deadline at the task's
time, the value of ``time_ns`` when the task enters its cell's queue. The
frames that run ahead of the task can't be later than that time, and a task
that waits for a lane therefore finds a flow active that was active when
the task was looked up. A flow idle past its deadline becomes
CLOSED, its record is deleted at its write-back and a flow-end record with
reason expiry is written. A frame that runs in the cell after the expiry and
before that write-back's snapshot is counted in this record, and its payload
is scanned as the continued stream of its direction (UDP payloads whole,
TCP bytes from the scan point on). A flow found active, and a renumber task, leave the
flow's state alone, and the write-back saves the current load number. After
an active flow's task, or a renumber task, the entry is placed at tick P + 1,
where the next visit places it by its deadline. A task that finds the flow
gone drops the entry.

A flow idle past its deadline is therefore given its expiry task at the first
tick whose fire time is at or after the deadline, and its flow-end record's
time lies within one tick of the deadline, plus the time to read the tick's
list and run the task, as long as no tick is late. An insert's first visit
is placed from the end of the 1,024 ns unit in which its notice is taken,
because the record keeps its last time in units of 1,024 ns. A flow that is
moved, or whose task found it active, waits for tick P + 1 instead, so it is
given its task within one tick of the later of its deadline and the move. A
flow whose state shortened its timeout since its last visit is given its
task at its next visit.

7.3 Timer region
----------------

The timer region is 2,396,746 blocks of one 64-byte line (146.3 MB), which
hold two entries for every slot of the largest table. Block b is at
TIMER_BASE + 64 b. A tick's entries gather on chip, up to six of them, and
the seventh completes a block. Each tick's list is two chains of full
blocks, which take the tick's blocks in turn, each with the block written
last at its head. Word 0 of a block (bytes 0 to 7) holds the next block of
the chain in bits [21:0] and a valid bit in bit 63. Words 1 to 7 hold
entries: the slot in bits [22:0], the stamp in bits [31:23] and the flow ID
in bits [63:32]. A block is written once, as a whole line, and is read once,
when its tick fires, and then freed. The entries still on chip when the tick
fires go to their visits without a memory access. Free blocks are kept on chip, spilled to a chain
through word 0 when they exceed the on-chip list, and blocks never used
since the last table clear are taken in address order.

Errors of the timer region are reported as error records, with the slot
0xFFFFFFFF, as listed in the table below.

====== ======================================================= ===============================
Reason Case                                                    Count field
====== ======================================================= ===============================
5      an entry found no free block, and is lost; its flow is  entries lost since the last
       not visited again (WHEEL_NO_BLOCK counts each one)      record of reason 5
6      a block read failed four times: a list's block ends     entries lost since the last
       the walk of its chain, a free chain's block ends the    record of reason 6
       chain
====== ======================================================= ===============================

A failed block read is issued again up to three times before reason 6 is
raised, so a single error loses nothing. Each failed block read also raises
an error record of reason 1 and sets ERR_STATUS bit 0. A record read that
fails drops its entry. A failed timer write is handled as any HBM write error
(section 11), with an error record of reason 2 and the interrupt.

A table clear (CTRL.TABLE_CLEAR) empties every list of the wheel and the
block pool in 4,096 cycles, and STATUS.CLEAR_BUSY stays set until that is
done. It writes nothing in the timer region. A reset starts the same clear.
The clear sets the wheel position to 0 and the load floor (section 7.4) to
the current load number, and the wheel's first tick fires TICK_NS after the
clear ends. Visits and notices in progress are dropped, and notices taken
during the clear are placed when it ends. The flow table answers the tasks it
holds at the clear as not found, except a lookup it has already offered to
the context manager, which runs when that lookup is taken. A lookup that
reaches the flow table during the clear starts when the clear ends. This
holds for a task's lookup as well, so an expiry task whose lookup was
offered before the clear can still end its flow, and its flow-end record is
then formed after the flow table's part of the clear, outside the flow's
expiry window.

7.4 Load numbers
----------------

Every load starts a sweep of the wheel that brings every record to the new
load number. The sweep first waits for the visits in progress at its start
to finish, then for 4,097 ticks to fire, and then for the visits in progress
at that point to finish. Every record was then visited after the load, and
each visit that found an older number sent a task that saved the current one
(section 7.2). The number of the sweep then becomes the load floor, the
oldest load number that a record in HBM can hold. A load that completes
during a sweep starts the sweep again for its own number, and the floor
stays. A reset and a table clear set the floor to the current load number.

The loader refuses a load whose new number would equal the floor: when
STATUS.LOAD_NUMBER plus one equals the floor modulo 256, CTRL.LOAD_START sets
STATUS.LOAD_REFUSED and does nothing. STATUS.LOAD_FLOOR shows the floor.
Because a sweep needs the wheel running, 255 loads in a row with TICK_NS at 0
make the next one refused. The half-open table is aged by its own sweep
(section 4.5).

8 Registers
===========

8.1 Register map
----------------

The registers are listed in the table below. Offsets are byte addresses.
Access types: RO read only, RW read and write, W1C write one to clear, W1S
write one to start (reads zero).

====== ================== ====== ============ ===================================================
Offset Name               Access Reset        Description
====== ================== ====== ============ ===================================================
0x000  ID                 RO     0x48445049   block identifier
0x004  VERSION            RO     0x00010000   register map version
0x008  CTRL               RW     0x00000000   [0] ENABLE, [1] PAUSE, [2] TABLE_CLEAR (W1S),
                                              [3] LOAD_START (W1S)
0x00C  STATUS             RO     0x00000003   [0] DRAINED, [1] CLEAR_BUSY, [2] LOAD_BUSY,
                                              [3] LOAD_DONE, [4] LOAD_REFUSED,
                                              [15:8] LOAD_NUMBER, [23:16] LOAD_FLOOR
0x010  ERR_STATUS         W1C    0x00000000   [0] HBM read error, [1] HBM write error, [2] host
                                              error, [3] table full, [4] loader error
0x014  IRQ_STATUS         W1C    0x00000000   [0] hit ring, [1] event ring, [2] error
0x018  IRQ_ENABLE         RW     0x00000000   enables for IRQ_STATUS bits
0x01C  IRQ_COUNT          RW     0x00000001   [31:0] records per ring interrupt
                                              (coalescing count)
0x020  IRQ_TIMER          RW     0x00000000   [31:0] coalescing time in units of
                                              1,024 ns, 0 = off
0x028  PAGES              RO     0x00000000   [15:0] frame-store pages in use, [31:16] peak
                                              since reset
0x030  FIELD_MASK         RW     0x0000001F   key fields, section 3.2
0x034  MIN_TTL            RW     0x00000000   minimum IPv4 TTL and IPv6 hop limit
0x038  ERR_DROP           RW     0x00000000   bit n set drops error class n (bits 1 to 12)
0x03C  POLICY             RW     0x00000001   [1:0] UNTRACKED_VERDICT, [3:2] SYN_DATA_VERDICT,
                                              [4] reserved, [5] WINDOW_CHECK,
                                              [6] DISABLED_DROP; reset value sets
                                              UNTRACKED_VERDICT to mirror
0x040  TOEPLITZ_KEY0..11  RW     0x00000000   384-bit secret, word 0 first
0x070  TIMEOUT_EST        RW     0x00000000   [31:0] idle timeout, section 7.2
0x074  TIMEOUT_CLOSING    RW     0x00000000   [31:0] idle timeout, section 7.2
0x078  TIMEOUT_CLOSED     RW     0x00000000   [31:0] idle timeout, section 7.2
0x07C  TIMEOUT_UDP        RW     0x00000000   [31:0] idle timeout, section 7.2
0x080  TICK_NS            RW     0x00000000   [31:0] wheel tick period in ns, 0 stops
                                              the wheel (7.2)
0x084  ALERT_RATE         RW     0x0000FFFF   [15:0] tokens per millisecond of the alert
                                              limiter, burst depth 16 (5.3)
0x090  TABLE_BASE_LO/HI   RW     0            HBM table region base (bits [39:0])
0x098  SEGMENT_BASE_LO/HI RW     0            HBM segment region base
0x0A0  TIMER_BASE_LO/HI   RW     0            HBM timer region base
0x0A8  TABLE_BUCKETS      RW     22           log2 of the table's buckets (10 to 22)
0x0B0  HIT_BASE_LO/HI     RW     0            hit ring base in host memory (64-bit)
0x0B8  HIT_SIZE           RW     0            log2 of the hit ring size in bytes (12 to 30)
0x0BC  HIT_PROD_LO/HI     RW     0            host address the producer offset is written to
0x0C4  HIT_CONS           RW     0            [31:0] consumer byte offset, written by
                                              software
0x0D0  EVT_BASE_LO/HI     RW     0            event ring base
0x0D8  EVT_SIZE           RW     0            log2 of the event ring size in bytes
0x0DC  EVT_PROD_LO/HI     RW     0            producer offset address
0x0E4  EVT_CONS           RW     0            [31:0] consumer byte offset
0x100  LOAD_ADDR_LO/HI    RW     0            automaton image address in host memory
0x110  RETAIN_BASE_LO/HI  RW     0            HBM retained-store base (bits [39:0]), 4 KB
                                              aligned, bits [11:0] read as zero
0x118  RETAIN_PAGES       RW     0x00100000   [20:0] retained-store pages of 4 KB, 256 to
                                              2^20 (a written word outside the range,
                                              bits above the field included, is
                                              clamped), written
                                              while CTRL.ENABLE is clear, before a table
                                              clear
0x11C  RETAIN_WINDOW      RW     0x000000FF   [7:0] span limit in pages touched, 1 to 255,
                                              0 acts as 1
0x120  RETAIN_AGE         RW     0x00000000   [7:0] release age in units of 16 wheel ticks,
                                              0 = no release by age
0x124  WHEEL_HORIZON      RW     0x00000FFF   [11:0] horizon in wheel ticks, 1 to 4,095,
                                              0 acts as 1 (section 7.2)
0x128  SEGMENT_CHUNKS     RW     0x00040000   [18:0] segment region in chunks of 256 B,
                                              256 to 262,144 in multiples of 64 (a
                                              written word outside the range, bits
                                              above the field included, is clamped),
                                              section 4.1
0x12C  SEGMENT_WATERMARK  RW     0x00004000   [18:0] free chunks below which eviction
                                              starts, at most 262,144
0x400  COUNTERS           RO     0            64-bit counters, section 8.2
====== ================== ====== ============ ===================================================

A register pair _LO/_HI holds bits [31:0] and [63:32] at consecutive
offsets.

STATUS.CLEAR_BUSY is also set after reset until the segment store has cleared
its chunk bitmap, about 4,100 cycles, because a segment offered before then
would be refused. It stays set, after reset and after a
table clear, until the retained store has swept its page and retainer
bitmaps and filled its page and retainer pools. Requests to the store wait
until then.

The retained store takes RETAIN_PAGES x 5 KB of HBM from RETAIN_BASE: the
pages of 4 KB, followed by a retainer of 1 KB for each page.

8.2 Counters
------------

Counter n is at 0x400 + 8 n (low word) and 0x404 + 8 n (high word). A read of
the low word latches the high word, so a read of the low word followed by the
high word is consistent. Counters wrap at 2^64 and are cleared only by reset.
A counter may lag its events by up to 64 cycles. The counters are listed in
the table below.

===== =================== ============================================================
Index Name                Counts
===== =================== ============================================================
0     RX_FRAMES           frames accepted on ingress
1     RX_BYTES            bytes accepted on ingress
2     TX_FRAMES           frames sent on egress
3     TX_BYTES            bytes sent on egress
4     DROP_FRAMES         frames dropped for any reason
5     MIRROR_FRAMES       frames sent with the mirror flag
6     BYPASS_FRAMES       frames that took the bypass path
7     LOOKUPS             directory lookups
8     CELL_HITS           lookups that joined a resident cell
9     CELL_MISSES         lookups that opened a cell
10    REF_CAP_DROPS       frames dropped at a cell's reference cap
11    UNTRACKED           frames of untracked flows
12    OUT_OF_WINDOW       segments outside the window
13    RETRANSMIT          retransmissions below the scan point
14    HELD_DROPS          segments dropped instead of held (hold answered HOLES, BYTES,
                          SHARE or TABLE)
15    INSERTS             records inserted
16    DELETES             records deleted
17    TABLE_FULL          inserts that found no place
18    HALF_OPEN_HITS      contexts delivered from the half-open table
19    HBM_READS           HBM read bursts issued
20    HBM_WRITES          HBM writes issued
21    HITS                hit entries written
22    ALERTS              alerts raised
23    ALERTS_DROPPED      alerts suppressed by the rate limiter
24    EVICTIONS           eviction records written, for every reason
25    FLOW_ENDS           flow-end records
26    HIT_RING_STALL      cycles a hit block waited for ring space
27    EVT_RING_STALL      cycles an event waited for ring space
28    MEM_ERRORS          HBM read bursts answered with an error, HBM and host write
                          responses with an error, and host read beats with an error
29    PAGE_LIMIT_DROPS    frames dropped above their cell's page share
30    HELD_SEGMENTS       segments placed in the segment store
31    UNCHECKED           segments answered UNCHECKED by the segment store
32+n  ERR_n               frames of error class n (n = 1 to 12)
45    CONFLICTS           overlaps whose bytes differed from an earlier arrival
46    SEGMENT_ERRORS      HBM error responses to read-backs of held segments
47    REFUSED_INSERTS     inserts refused because the insert queue was full
48    RETAIN_WINDOW_DROPS in-order segments dropped at the RETAIN_WINDOW limit
49    RETAIN_FULL_DROPS   in-order segments dropped for want of a page or a retainer
50    RETAIN_BUSY_DROPS   segments dropped with 16 comparisons in progress
51    ACK_AHEAD_DROPS     segments dropped for an acknowledgement above the other
                          direction's scan point
52    STRIPPED            segments forwarded with their payload removed
53    RETAIN_CONFLICTS    segments dropped because they differ from the retained copy
54    RETAIN_RELEASES     release records written
55    RETAIN_SLIDES       acknowledgement points moved up for a read-back frame
56    PARK_REFUSED        new contexts refused because their half-open set's four ways
                          are all parked
57    PARKED_DROPS        segments above the scan point of a parked context, dropped
58    EARLY_DATA_DROPS    segments above the scan point of a flow not yet ESTABLISHED,
                          dropped
59    WHEEL_NO_BLOCK      wheel entries that found no free timer block
60    SYN_DATA            SYN or SYN-ACK frames whose payload was removed, or that were
                          dropped for it
61    SYNACK_DROPS        SYN-ACKs dropped because their acknowledgement is not the
                          initiator's ISN plus one
===== =================== ============================================================

9 Interrupt
===========

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. The hit
and event ring bits are set when IRQ_COUNT records have been published to the
ring since the bit was last cleared, or when IRQ_TIMER has passed since the
first such record. A record counts as published when the write response of a
producer offset write that covers it has arrived, so a handler that reads the
producer offset after the bit is set finds every record counted. The error bit
is set by every error that sets an ERR_STATUS bit, whether that bit was set
already or not.

10 Control
==========

10.1 Start-up
-------------

After reset, software writes the base registers, the secret and the policies,
sets CTRL.TABLE_CLEAR and waits for STATUS.CLEAR_BUSY to fall. A table clear
empties every fingerprint, the half-open table and the timer wheel (section
7.3), so every slot reads as free. It then loads an automaton and sets CTRL.ENABLE.

10.2 Loader
-----------

The loader writes the automaton into all 20 engines at once. It starts on
CTRL.LOAD_START only while STATUS.DRAINED is set; otherwise it sets
STATUS.LOAD_REFUSED and does nothing, and it also refuses by the load floor
(section 7.4). Software drains the block by setting
CTRL.PAUSE, which stops admission of frames and control tasks (ingress stalls
once the lookup queue fills), and polling STATUS.DRAINED, which is set when no
context is resident, no task is queued and no write-back is in progress.
From the accepted LOAD_START until the load ends, admission of frames and
control tasks is stopped as by CTRL.PAUSE, whatever CTRL.PAUSE holds, and
STATUS.LOAD_BUSY is set. The loader writes the engines only once
STATUS.DRAINED is set again with admission stopped, so a frame admitted in the
cycle of the write is scanned by the old automaton. Every frame is therefore
scanned by one complete automaton. STATUS.LOAD_DONE is set at the end of the
load. A host read error ends the
load with ERR_STATUS bit 4 set. STATUS.LOAD_NUMBER counts the loads that
completed since reset and wraps from 255 to 0. A load that ends with a loader
error leaves it unchanged.

Automaton states are numbers of the image they were reached in. Every
write-back saves the current load number in the state line, and a fresh
context takes it too. When a task starts on a context whose saved number
differs from the current one, the automaton state of both directions returns
to the root before the frame is scanned, so a pattern that spans the load is
not found. The number wraps after 256 loads, and the wheel's sweep and the
loader's refusal (section 7.4) keep a saved number from ever matching a later
load.

11 Errors and policy
====================

Every error has a counter and a defined action, given in the table below.

=============================================== =============================================
Case                                            Action
=============================================== =============================================
error classes 1 to 12                           bypass, forward or drop by ERR_DROP
TCP frame with no record that is not handshake  POLICY.UNTRACKED_VERDICT
SYN or SYN-ACK with payload                     alert, payload removed or frame dropped by
                                                POLICY.SYN_DATA_VERDICT, counted
SYN-ACK acknowledging more than ISN plus one    alert, dropped, counted
segment above the scan point before ESTABLISHED dropped, counted
or of a parked context
segment outside the window                      dropped when WINDOW_CHECK, no state change
frame at its cell's reference cap (16)          dropped, counted
frame above its cell's page share               dropped, counted
table full at insert                            event, flow without a record, TCP flow
                                                untracked
insert queue full                               refused, counted, TCP context parked
hit ring or event ring full                     backpressure, stall counter
HBM write error response                        address poisoned, ERR_STATUS, interrupt
HBM read error or read of a poisoned address    flow untracked, error event, ERR_STATUS
HBM read error of a retained-copy comparison    segment forwarded, alert of reason 5, error
                                                event of reason 1, ERR_STATUS
host write error response                       ERR_STATUS, interrupt
=============================================== =============================================

A failed write poisons the byte lanes it carried, and a later successful
write to the line clears the lanes it carries. The line stays poisoned until
none is left. A read of one to four lines fails as a whole, with one error
record, when any of its lines fails. A failed read of a record that a
relocation moves ends the insert as if the table were full, with a table-full
event and an error record of reason 1, and the records already in the table
stay in it. An insert whose search for its own key meets a failed key-line
read and no key line with its key ends in the same way, so a flow never gets
a second record. When the insert had a free candidate, its key lines are
read once more before it ends.

A lookup whose record reads fail without showing the flow's key line reads
the key lines of its candidate slots once more, and when one holds the
flow's key, the state line of that slot alone. Its frame then gets an
untracked context, which keeps the record's fields when that state line was
read. When either pass read the flow's key line, the record in that slot is
deleted at the context's write-back, without a flow-end record, so the flow's
later frames find no record (section 4.4). A record whose state line alone
can't be read thus takes two failed reads and is deleted. A record whose key
line can't be read stays in place, and every lookup that meets it is
untracked the same way.

A cell's page share is one eighth of the frame store's free pages. A frame
takes its length divided by 256, rounded up, in pages, and they count against
its cell from its lookup until it is released to egress. A frame is above the share
when its cell already holds pages and those together with the frame's own
exceed the share. A flow's only frame is therefore never dropped by the share.

12 Reset
========

A reset clears all on-chip state and drops every frame and record in flight.
No port accepts a transfer while ``rst_n`` is low: tready of the ingress
stream, awready, wready and arready of the register slave and every valid of
the masters are low. The stream and master ports accept a transfer in the
first cycle after reset ends. The register slave takes an access presented in
that cycle one cycle later. HBM contents survive a reset, but the
fingerprints, the half-open table, the holders and the wheel are gone, so
software runs a table clear before it sets CTRL.ENABLE. The AXI slaves
attached to the block are reset with it. The block has one clock and
one reset; there is no reset of part of the block.

13 Concurrent requests
======================

Where two requests meet on one address or resource, the outcome is given in
the table below.

======================================= =======================================================
Requests                                Outcome
======================================= =======================================================
lookup and release of one cell in one   the release is applied first; the lookup then joins
cycle                                   the cell (count from 0 to 1 rejoins a draining cell)
packet in the cycle its flow's last     the packet joins the draining cell and runs on the
reference drops                         context in the cell; the write-back in progress
                                        completes and a later one writes the newer context
write-back and read of one slot         the read returns the write-back's line once the write
                                        is accepted into the write queue, and the older line
                                        before that
two write-backs of one cell             the second starts only after the first's result is
                                        returned to the cell
two inserts into one bucket             a free slot goes to the first insert that reaches the
                                        head of the queue and is held until written, so the
                                        second sees it taken and takes another, relocates or
                                        fails
relocation and lookup                   lookups of the moved flow's buckets wait until the
                                        move is visible
two relocations that need one bucket    the one that started later waits until the earlier
                                        one releases the bucket; the earlier one waits at most
                                        511 cycles for the later one, then moves another flow
                                        or fails
expiry and packet of one flow           both run in the cell in lookup order; an expiry that
                                        finds the flow active re-arms its wheel entry
wheel visit and insert, move or delete  the visited entry is dropped and the new owner's entry,
of its slot                             placed by the change, is the live one; a visit writes
                                        no timer field, and a visit's record read waits for the
                                        queued timer field write of its slot
expiry task and relocation of its flow  the task finds the flow by its key; the entry at the
                                        new slot is the live one
two writes to one HBM line              issued in acceptance order, never together
loader and traffic                      the loader starts only when drained
delete and insert of one slot           the insert may take the freed slot once the delete is
                                        accepted; the two writes reach HBM in that order
insert and lookup of one key            a lookup that read the fingerprints before the insert's
                                        key line was accepted gets a fresh context, after it
                                        the record (R3 keeps both from meeting in one cell)
read of a line with a queued write      the read returns data no older than the latest write
                                        accepted before it, and may return a newer one
======================================= =======================================================
