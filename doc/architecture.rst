.. =============================================================================
.. architecture.rst: units, packet path, ownership rules and budgets
.. =============================================================================

===========================
Hiddenite-DPI Architecture
===========================

1 Design
========

The block follows the flow-context platform of the reference thesis on a
stateful flow-processing platform (chapter 4): a flow identifier computed from
the headers, a context manager whose guard units know which flows are resident
in which processing unit, a transaction memory that lets context misses
overlap, write-back ahead of reads, a binder that restores order, and
application endpoints. Here the endpoints are TCP reassembly, stateful
filtering, pattern scanning and flow accounting, and the platform is scaled to
100 Gb/s, 4M flows and one clock of 425 MHz.

A frame is written into an on-chip frame store as it arrives, and from then on
only its handle travels. The context of its flow is looked up in a directory
of 320 context cells spread over 20 engines. A hit joins the resident context
without a memory access. A miss allocates a cell and fetches the context from
the flow table in HBM while the frame waits in the store. Each engine runs the
tasks of one cell strictly in order, classifies each TCP segment against the
context, scans the new stream bytes, and reports the completion. The binder
merges completions into the egress order, releases the frame, returns the
reference and writes the context back when the last reference of a cell
returns.

2 Units
=======

The units are listed in the table below in the order a frame crosses them.

=========== ================================================== =====================================
Unit        Role                                               Main storage
=========== ================================================== =====================================
hd_parse    parse, check, key, flow ID, hashes, frame write    pipeline and lookup queue
hd_pbuf     frame store, page allocation, descriptor store     512 KB in 2,048 pages of 256 B
hd_cmgr     directory, references, placement, dispatch         320-entry full-key directory
hd_ftab     record lookup, insert, delete, half-open table     fingerprints (4 MB), half-open (4 MB)
hd_mem      HBM master, arbitration, write queue, poison       write queue, poisoned table
hd_engine   16 cells, task queue, hd_tcp, two hd_scan lanes    cells, 256 tasks, automaton
hd_bind     completion merge, release, reference, write-back   write-back table
hd_egress   release order, verdict, transmit, page free        release queues
hd_age      timer wheel, expiry tasks, sweep, flow-end records wheel heads and tail blocks, free blocks
hd_host     registers, counters, interrupt, loader, rings      ring state
=========== ================================================== =====================================

The interfaces between units are SystemVerilog interfaces with modports, one
per boundary (rtl/common). The top level ``hd_top`` has flat ports.

Every RAM sits behind one of the wrappers in the table below (rtl/common). A
wrapper builds a small array from flops and a larger one from the platform's
memory macros (``hd_ram_array``).

================= ==============================================================
Wrapper           Behaviour
================= ==============================================================
hd_ram_sp         one port, read data one cycle after a read and held until the
                  next read
hd_ram_sp_wmask   one port with a lane write mask, lanes written where their mask
                  bit is set, read data one cycle after a read and held until the
                  next read
hd_ram_1r1w       one read and one write port, a read of the address written in
                  the same cycle returns the old data
hd_ram_2r1w       two read ports and one write port, old data on a read of the
                  address written in the same cycle
================= ==============================================================

Each engine is placed as a hardened sub-block, ``hd_engine_hard``, whose
ports are flat vectors. The thin shell ``hd_engine_shell`` keeps the
interfaces on the ``hd_top`` side and connects their fields to those ports,
so the 20 engines are synthesized and compiled for simulation once.

3 Packet path
=============

1. ``hd_parse`` takes one beat per cycle without a bubble, writes it into the
   frame store, and checks the frame. At the last beat it has the descriptor:
   canonical key, direction, flow ID, the two bucket hashes and fingerprint,
   TCP header fields, TTL, payload position and length, timestamp and error
   class. The descriptor is written once into the descriptor store beside the
   frame.
2. A frame with an error class, or any frame while the block is disabled,
   goes to ``hd_egress`` on the bypass path with the action of its class.
3. A flow frame enters the lookup queue. ``hd_cmgr`` takes one lookup every
   two cycles and compares the full key with all 320 cells. A hit joins the
   cell. A miss allocates a free cell in the least-loaded engine and sends a
   context request to ``hd_ftab``. Either way the task is appended to the
   engine's queue for that cell at once, so dispatch order is lookup order.
4. ``hd_ftab`` finds the context in the half-open table, in HBM, or nowhere,
   and delivers it into the cell.
5. The engine runs the cell's tasks in queue order, none before the cell is
   loaded. ``hd_tcp`` classifies the segment, and a lane scans the new
   in-order bytes at one byte per cycle and updates the context.
6. ``hd_bind`` merges the completions of the 20 engines into one stream, which
   is the egress order. For each completion it hands the release to
   ``hd_egress`` and only then returns the reference to ``hd_cmgr``.
7. When a cell's last reference returns, ``hd_cmgr`` asks ``hd_bind`` to
   write the context back (section 4).
8. ``hd_egress`` reads each released frame, sends, marks or drops it, and
   frees its pages.

4 Context ownership
===================

4.1 Cell states
---------------

A cell is FREE (on its engine's free list), PENDING (in the directory with
references but no context yet), LOADED (holding the context), or DRAINING (no
references, a write-back in progress or its result held by R1, still in the
directory). Each cell also
has a released bit, set by every reference return and cleared when a
write-back command is issued. The bit replaces a generation counter: a
counter of N bits wraps after 2^N returns during one write-back, which a
throttled write port allows, and the cell would then leave the directory with
an unwritten context.

4.2 Rules
---------

The rules that keep ownership, order and data consistent are the following.

R1
   The directory does one lookup and one reference return per cycle. Within
   one cycle a cell's entry is updated by the return first, then by the
   lookup's commit, then by the write-back result, each seeing the one
   before. Allocations and removals are forwarded to lookups still in the
   pipeline, and a cell matched by a lookup in flight is not removed before
   that lookup commits. A write-back result that finds such a cell without
   references is held, unless the lookup joins the cell in the same cycle,
   and is applied again in each later cycle. When the lookup has joined,
   the held result only ends the write-back. When the page limit has
   dropped it, the held result settles the cell as in R3, so a dropped
   lookup never leaves a cell DRAINING without a write-back. Only one
   lookup is in resolve or commit at a time, so at most one cell holds a
   result, and a held result and a new one may each remove a cell in the
   same cycle.
R2
   A lookup that matches a DRAINING cell rejoins it (one reference, LOADED).
   The write-back in progress completes, and a later one writes the newer
   context.
R3
   A cell has at most one write-back in progress. When the write-back is
   visible to every later read (accepted into the ``hd_mem`` write queue, or
   written into the half-open table) and the cell has no references: if its
   released bit is clear, it leaves the directory; if it is set, a new
   write-back starts.
R4
   A write-back that changes slot ownership (insert, delete, refused insert)
   returns its result to the cell in the cycle its write enters the write
   queue, before the next write-back of the cell can start. A cell rejoined
   after a delete holds a new flow without a slot, so its next write-back is
   an ordinary insert. An insert that finds its own key overwrites it. A
   write-back that sends its cell a job (section 5.3) returns its result
   only after the job has ended and its last write has been taken, so the
   cell keeps the context meanwhile and no other write-back of it starts.
R5
   A frame that joins a cell never runs before the frame that caused the
   cell's context read, because dispatch is in lookup order and no task runs
   before its cell is loaded.
R6
   A cell opened by a SYN or SYN-ACK without an HBM read reads HBM when the
   first other frame joins it, and that frame waits for the read. The
   half-open rule of section 5.3 decides which context wins.
R7
   A task's update of a cell is written in one cycle, so a write-back snapshot
   sees a cell either before or after every task. A snapshot waits while a
   lane holds a context closed by expiry, and a frame on a cell ended by its
   teardown snapshot starts a new flow, so it is counted in exactly one
   flow-end record.
R8
   A reference returns only after its completion has entered the egress
   order, so a later residency of the flow in another engine can't overtake
   it.
R9
   A cell holds at most 16 references. A frame that finds its flow's cell at
   the cap is dropped and counted, so one flow faster than a lane can't stall
   lookup. Each engine's task queue has 16 places for each of its 16 cells and
   is never full. An entry holds the task's kind, handle and reread bit and
   bits [49:10] of the time it entered the queue, by which an expiry task is
   judged (Interface, section 7.2).

   A cell also holds at most its page share, one eighth of the pages now free
   (Interface, section 11), because the reference cap alone lets one flow of
   9,000 B frames (36 pages each) hold 576 of the 2,048 pages. Four flows of
   10 Gb/s each, all above their lanes, would want 2,304 pages and stall
   ingress. Under the share, N such flows hold at most N/8 of the free pages
   F, so F is at least (2,048 - B) / (1 + N/8) with B pages held by other
   traffic. For four flows beside 60 Gb/s of benign 9,000 B frames (B about
   670), F stays above 900 and the four hold about 460 pages. A flow within
   its lane holds at most two frames, 76 pages at the 9,728 B maximum, which
   is within the share while more than 608 pages are free, and a flow's only
   frame is never dropped by the share. ``hd_cmgr`` counts a frame's pages,
   the frame length rounded up to 256 B, from its lookup until its reference
   returns, and checks the share in the resolve stage.

The three invariants of the block follow from these rules. A flow is resident
in at most one cell, and each residency ends in exactly one write-back of its
latest context. Each stream byte reaches the scanner once and in order, and
every gap is announced. A context read returns the latest write.

4.3 Protocol models
-------------------

Two Murphi models (model/, run by ``make model``) check the rules before and
beside the RTL. The message model covers the directory, cells, binder,
flow-table inserts and deletes and the write queue at two engines of two
cells, two flows and one bucket pair. The pipeline model steps the lookup
pipeline cycle by cycle at two engines of two cells and three flows. The
pipeline as first planned failed in three ways, and the fixes are part of R1
and R3: the commit stage reads the count after the same cycle's return; a
return to zero in the cycle of a write-back result is seen by that result;
and the released bit replaces the generation. Each counterexample is a
directed test of ``hd_cmgr``. What the models leave out is listed in
model/README.rst.

5 Flow table
============

5.1 Records and buckets
-----------------------

The table holds 8M records of 128 bytes in 4M buckets of two slots. A record
is a key line, written at insert, and a state line, written at every
write-back, so a write-back costs one 64-byte write. The first write-back
after a lane decides a reuse (section 5.3) also writes created into the key
line, ahead of the state line. The cell marks the reuse, and the next
snapshot carries the mark to ``hd_bind`` in bit 1 of the key line's flags
byte, which is never written to HBM. Each flow has two
candidate buckets: bucket1 from the flow ID and bucket2 from a Toeplitz hash
under a host secret, so an attacker can't choose keys that collide in both.
A 4-bit fingerprint per slot, kept on chip, lets a lookup read only the
candidates that can hold its key, about 1.09 reads for a present key and 0.13
for an absent one. The number of buckets in use is set by TABLE_BUCKETS, and
the fingerprint RAM is sized for the largest table.

A lookup holds one of 128 lookup entries from acceptance to delivery, which
keep its request, key, half-open result and the lines it has matched. Each
candidate read takes one of 64 context tags when it is issued and returns it
when its last line enters the delivery buffer. The tag names the lookup and
the candidate, so lines are matched to their lookup in whatever order HBM
returns them, and contexts are delivered in the order their reads complete.
A lookup by slot (a control task) searches every candidate of its key, so it
finds a record that a relocation moved after the task read it.

A lookup whose reads end with an error and without its key reads the key
lines of its group of candidates once more, under the same lookup entry.
``hd_mem`` fails every line of a read in which one line fails, so a poisoned
state line would hide a readable key line from a second read of both lines.
When a key line of the second pass holds the key, the state line of that slot
is read alone. The group is kept per lookup when it is first queued and is
queued again in a cycle that no new group takes, so the group queue keeps one
place per lookup.

A lookup reads its fingerprints and its half-open set on two ports that the
write stage also uses, one cycle each per insert. Each read is sent as soon
as its own port is free, and the lookup takes its entry with the first of
them, so the write stage never takes a lookup cycle from the other port.

A lookup starts from an admission register. When a mover holds one of its
buckets (section 5.2), it leaves the register for one of four places aside,
and the lookups behind it start. It returns once the locks it met have been
released and every older lookup aside that shares a bucket with it has
started. A lookup from the slice that shares a bucket with one aside is set
aside behind it, so the lookups of one bucket, and therefore of one flow,
start in the order they arrived. A new lookup enters the register only while a
place would be left for it, so lookups wait in the queue behind a lock only
when every place is taken.

5.2 Insert and relocation
-------------------------

An insert takes a free candidate slot that no other insert has reserved. When
all four are taken, occupants are moved to their other bucket, at most four
moves, from the end of the chain backwards so every flow stays findable.
Only flows that are not resident and hold no segments move, and each move is
issued after the previous one's write response. An insert that finds no place
raises a table-full event, and the flow is untracked. Records are never
evicted to make room. Fingerprints change in the cycle the matching write
enters the write queue.

Slot-changing write-backs are taken one every two cycles. Each carries the
binder's ID, and its answer returns the ID, so answers leave in the order
the operations finish. An insert reads its fingerprints as it enters the
queue. The head of the queue and the place ahead of it are registers. As
the place ahead of the head takes its insert's fingerprint result, the
writes made since the read are applied from the history, and every later
write is applied while the insert waits there and at the head, so it never
takes a slot that an operation ahead of it took or holds. The history
entries that touch the insert's candidates are marked as it enters that
place, so the result is combined only with the newest marked write of each
candidate. Half-open writes, deletes and inserts that find a
free slot and no candidate with their own fingerprint then take the write
stage, two cycles for an insert.

An insert whose candidates hold its own fingerprint and that has a free
candidate goes to ``hd_ftab_own``. It holds that free slot while the key
lines of the matching candidates are read, one read per bucket on the table
port, and the operations behind it go on. When the reads are back it takes
the write stage ahead of the queue, with the slot of its own record if a key
line holds its key, or else with the held slot. When a read failed and no key
line held its key, the insert is handed to a mover instead, ahead of the
head of the queue. From then on it holds neither its slot nor its buckets,
and its mover starts only when no mover holds either of its buckets. The
mover reads the key lines again, and when one of its own-key reads fails
without finding the key it ends the insert as if the table were full, so a
record that could not be read is never joined by a second copy.

An insert that finds no free slot is handed to a free mover
(``hd_ftab_slow``, grouped in ``hd_ftab_movers``), and the queue goes on
behind it. The insert waits one cycle in a register before its mover starts,
and its buckets count as that mover's locks meanwhile. A mover locks the
insert's two buckets when it starts and claims the other bucket of each
victim before it reads that bucket's fingerprints. Starts and claims take
alternate cycles, claims are granted to one mover per cycle, and a mover
starts only over buckets that no other mover holds, so no bucket is in two
chains. A mover begins work on a bucket only when the work stage and the
own-key places hold no slot in it. A lookup of a locked bucket is set aside
at admission (section 5.1), and a mover waits for the lookups already reading
a victim's bucket, so a moved flow is found at every cycle.

An operation at the head whose buckets a mover holds leaves the head for one
of four places aside, and the operations behind it go on. An insert takes its
fingerprints with it, and every later write is applied to them there. The
operation returns to the head once the locks it met have been released and
every older operation aside that shares a bucket with it has left, and it
goes back to its place if a new lock holds its bucket by then. An operation
that shares a bucket with one aside is set aside behind it, so the
write-backs of one bucket, and therefore of one flow, leave the head in the
order they arrived. The queue hands an operation to the head only while a
place would be left for it, so the queue waits behind a lock only when the
places are taken.

A victim whose other bucket is held by another mover is not passed over. The
mover waits until that bucket is released and then claims it. The wait has no
bound when the holder started earlier. When the holder started later, the
wait ends after 511 cycles, and only then is the victim passed over. Every
wait without a bound therefore points to an older mover, so no cycle of waits
can form.

Every key line that the table port takes for an insert or a move carries
the timer field of its wheel entry (bytes 0 and 1), valid and stamped with
the wheel's current stamp, and its slot notice carries the same stamp, so an
insert costs the timer region no field write. A request that waits for the
port keeps the stamp it was first offered with.

The movers take the table port after the work stage and the own-key reads,
and their fingerprint writes enter the same history. Their requests pass one
register on the way to the port, and a fingerprint write and slot notice take
effect when the port takes the key line. A mover keeps its locks until then,
and answers when its insert's key line and half-open removal are taken. The
victims' lines are kept in one RAM that the movers share, two lines for each
step of each chain, and a mover reads its line from there into a register
before it offers the move write.

The sizes of the write-back pipeline are given in the table below.

=============================== ======= ==========================================
Resource                        Size    Bound
=============================== ======= ==========================================
Insert queue                    8       write-backs between the port and the head
Places aside                    4       operations whose buckets a mover holds
Fingerprint history             144     writes between an insert's read and the
                                        head taking its result
Own-key places                  8       inserts reading their key lines
Movers                          16      relocating inserts in flight
Locks per mover                 6       the insert's buckets and four alternates
Slot-notice queue               64      notices not yet taken by ``hd_age``
Refusal wait                    3       cycles of a full queue
Refusal wait behind a mover     1,023   cycles of a full queue
=============================== ======= ==========================================

An insert is refused when the queue has been full for three cycles, or for
1,023 cycles while the head waits for a free mover or the queue waits for a
place aside. It is answered at once as an insert that found no place, but it
raises no event and is counted in REFUSED_INSERTS. The short wait keeps the
write-back port at the packet rate while inserts are refused, because the
write stage is fully loaded at one insert every two cycles. The long wait
outlasts one relocation, because a refused insert loses its flow's context.

Relocations are bounded by their own latency. A one-move insert holds its
mover for a victim read and then for the two move write responses, which
must return before the insert overwrites the victim's old slot. At 150 to
400 ns of HBM latency (117 cycles on average) that is about 250 cycles, and
the lock, fingerprint and residency steps add the rest. Each insert also
holds one of the binder's 16 write-back IDs until it is answered, so 16
movers take as many relocating inserts as the IDs allow, and the answer
table and fingerprint history are sized for all of them. When every 64 B
frame starts a new flow (0.35 inserts per cycle) at load 0.5, 9.0% of the
inserts move a flow (``make test T=ftab_fill``), which asks for 0.032
relocating inserts per cycle. ``make test T=ftab_burst`` takes 100 inserts
that each move one flow at 0.051 per cycle with no refusal, each answered
349 cycles after it is taken on average.

The fingerprints are kept in two banks by bucket parity, and each bank in two
halves by row parity. A lookup or an insert reads its two buckets in one
cycle unless both fall in different rows of one half (one read in four), and
then in two.

5.3 Half-open flows
-------------------

TCP flows whose handshake is incomplete live in an on-chip table of 32K
entries (8K sets of four ways), so a SYN flood never writes HBM. An entry is
a whole record, key line and state line (1,024 bits, so the table is 4 MB in
macros), and a context that passes through the table keeps every field, the
load number and the holder included. A SYN or SYN-ACK that misses the
directory and the half-open table gets a fresh context without any HBM read.
A context reaching ESTABLISHED is inserted into HBM at its write-back. When a
frame finds both a half-open context and an HBM record, the half-open context
wins only if the frame completes its handshake, which only a frame of the
initiator can do; the old record then ends with a reuse record. Otherwise the HBM record wins and the half-open entry is
dropped with an alert. The table takes one operation every cycle. An
operation on a set that an older one has not yet written takes the newer set
from the stage ahead of it or from the write register, so no operation waits
for another. Each way is kept in a RAM of its own and is written only when the
operation changes that way.

A sweep reads one set in every cycle the table's port is otherwise idle, with
the time taken from ``time_ns``, so entries age without traffic. It clears the
handshake ways idle longer than the closed timeout. For three passes after
every load it also brings every way whose load number is not the current one
to the current number with both automaton states at the root, as the engine
does when a task starts. No half-open context therefore resumes an automaton
state of an older image once a pass has followed the load.

A flood of random SYNs replaces an entry of a loaded set within a few hundred
microseconds, far less than a distant client's round trip. Unanswered entries
are therefore replaced before answered ones, so a connection whose SYN-ACK has
been seen keeps its entry until the ACK. An entry lost before the SYN-ACK is
rebuilt from the SYN-ACK, whose acknowledgement gives the initiator's ISN. The
initiator's window scale is then unknown and is taken as 14 when the SYN-ACK
carries the option. The initiator's windows bound the responder's data, so
the window check can't drop that data for a window the initiator really
gave.

A TCP context whose insert is refused (section 5.2) is parked in its
half-open set in its own state, ESTABLISHED or later, with the parked bit of
its state line set. A full set replaces only ways in a handshake state, and
a set whose four ways are all parked refuses the new context, which is
counted in PARK_REFUSED. Parked ways are not aged by the sweep. The binder
writes the parked context as a half-open write-back of its own once the
refusal is answered, and the cell stays DRAINING until that write is taken,
so R3 holds. A parked context holds no segments, so a refused context that
names a holder is parked only after its cell has released the holder in a
job, described below.

``hd_ftab`` retries parked inserts itself, oldest first. Each way that
becomes parked is queued once, and a queue of 32K places holds every way. A
retry takes the way from the table and sends a control task (kind RETRY) for
its key to the context manager, like an expiry task. The task takes the
flow's cell like a frame, so a retry never races a cell that holds the flow:
if the flow is resident, the task joins that cell, and otherwise the cell
loads the parked context. The task changes nothing, and the cell's
write-back inserts the context as usual. An insert that is refused again
parks the context again at the end of the queue, and one that is taken
removes the way. Retries are sent one in 16 cycles at most, and only when no
insert has been refused for 1,024 cycles, so they take the insert path only
when it has room. A retry's take from the table goes ahead of a lookup's
half-open read, so its grant does not wait on the lookup's admission.

A TCP insert that finds no place, first or at a retry, raises the table-full
event and ends the flow untracked. When the context was parked, the binder
removes its parked entry first, so the flow is not retried again.

Both cases need a lane of the flow's cell, because only a lane can deliver
held frames to the scanner and give back retained spans. The binder sends a
job to the cell's engine on the snapshot port while the write-back is in
progress. The cell still holds the context then, because it stays DRAINING
until the result (R4). The engine runs the job ahead of the cell's queue, on
a free lane once no other task of the cell is running, as a control task of
kind RELEASE without a reference. Its completion passes through the
completion merge behind the frames it delivered, and returns the job's end
to the binder. The jobs are listed in the table below.

=========== === ============================== ==================================== ================================
Job         Tag Sent when                      Lane                                 After its end
=========== === ============================== ==================================== ================================
release     0   a TCP insert is refused and    sends a release request with the     a new snapshot of the cell,
                the snapshot names a holder,   holder and both scan points, and     which is parked without a
                or a snapshot after a release  delivers the held frames (section    second insert
                names one again                7.2); the flow goes on
end         1   a TCP insert finds no place,   marks the context untracked, and     the result, with no slot
                after the removal of a parked  the close check releases the held
                entry                          segments and both retained spans
=========== === ============================== ==================================== ================================

A frame that rejoins the cell during the write-back (R2) runs before or
after the job on the same context, so the cell never holds a holder that the
store has given up. After a release job, the second snapshot carries what
such a frame left. The insert is not sent again, because the refused context
must be parked and retried in its turn. The snapshot is parked without a
holder, or asks for another release job if the frame was held meanwhile.
After an end job, rejoined frames take the untracked verdict and
the cell's next write-back writes nothing.

5.4 Slot notices
----------------

``hd_ftab`` reports every change of slot ownership to ``hd_age`` on its
``slot_note`` port (``hd_slot_note_if``), in the order the changes become
visible, which is the cycle the key line or delete enters the write queue.
``hd_age`` drives the port's stamp, bits [8:0] of the wheel position, which
the flow table writes into the key line's timer field and copies into the
notice. An insert notice also carries the flow state of the record, which
picks the timeout its entry is placed by. The notices are listed in the
table below. A notice is held until taken, and
the write that makes it waits for room in a 64-entry queue, which holds a
burst of inserts while ``hd_age`` arms its wheel entries.

=========== ======================= ==================================================
Kind        Fields                  Sent when
=========== ======================= ==================================================
NOTE_INSERT flow_id, slot, stamp,   an insert's key line is written, including one
            state                   that overwrites its own record
NOTE_MOVE   flow_id, slot, old_slot a relocation writes the moved flow's key line at
            stamp                   its new slot
NOTE_REMOVE flow_id, slot           a delete clears the slot
=========== ======================= ==================================================

5.5 Timer wheel
---------------

``hd_age`` keeps the heads of each tick's list on chip, with the tick's tail
block, and the full blocks of the list in the timer region. A list is a tail
of up to six entries and two chains of full blocks. Its head holds the tail's
fill and, for each chain, a valid bit, the head block and the entry count. The tail entries sit in a RAM of 4,096
words of six entries (192 KB) beside the head RAM. Every change of a list
goes through one four-stage pipeline on the two RAMs, so appends and the
detach of a firing tick never need a search. The first stage registers the
op and the tick it targets, the second reads the head and the tail, the
third registers the reads and the fourth computes the new head into a
forward register. Two more registers delay the head and the tail word
written, and the first of them writes both RAMs. The reads miss the writes
of the four ops ahead, so the three older of these writes are forwarded into
the third stage and the newest one into the fourth. Tail words are forwarded
one by one, the newest write of each word first. A tick fires only while no
later stage holds a detach and the walks' tail register is empty, and an arm
is taken only with room in the write queue and four spare blocks for the ops
in flight.

An append writes its entry into the next word of the tick's tail, with no
memory access. The seventh entry completes the block. The six tail entries,
the new entry and a link to the head of the chain whose turn it is are
written to a spare block as one line, the block becomes that chain's head,
and the tail is empty again. The two chains take the blocks of a tick in
turn. Free blocks come from an on-chip recycle queue of 512, then from a
chain in HBM linked through word 0, then from blocks never used since the
clear. The region holds 2,396,746 blocks, seven entries each, two entries
for every slot of the largest table. An entry that would complete a block
and finds none is counted in WHEEL_NO_BLOCK and raises an error record
(memory error 5), whose count gives the entries lost since the previous such
record. The six tail entries stay. With a new flow in every 64 B packet the
timer port writes one line per seven entries, so the writes of an insert
come to about 2.1 beats per packet, 316M of the 425M per second that the
port carries.

An entry is placed at the tick its flow's timeout falls on, no earlier than
the next tick and no further ahead than the horizon. The horizon is
WHEEL_HORIZON ticks, and while RETAIN_AGE is set at most 16 RETAIN_AGE - 15
ticks, the least age at which a retained span is released. A visit to a flow
not yet due places it again the same way, so a flow is read once per
timeout or per horizon, whichever is shorter, and never at the timeout of
another state. The stale entries of deleted and moved flows leave the wheel
within one horizon, so a flood of 37M closes per second with a horizon of
0.32 s leaves fewer than 12M of them, within the region's 16.8M entries.

An insert's entry is placed by the timeout of the state in its notice,
counted from the end of the 1,024 ns unit in which the notice is taken, which
is never before the deadline base of the record's last time. The four
timeouts are divided by TICK_NS in one restoring divider of one quotient bit
per two cycles, which takes the states in turn and gives for each the tick
count k of the timeout and the remainder. A notice whose reference time lies s ns
after the current tick's fire time joins tick P + k + 1, or P + k + 2 when s
is above TICK_NS minus the remainder, bounded by the horizon, so no divide
sits on a signal. With TICK_NS below 1,024 the reference can lie further
ahead, and the entry is then placed early and placed again by its visit. A
state's count is used only while its timeout, TICK_NS and the horizon equal
those it was divided from. Until the divider has taken the state again, for
up to 140 cycles after a change, its notices join the next tick and their
visits place them by the deadline. A move joins the next tick, where its visit finds the deadline of the moved
record. The entry
carries the stamp of the notice and the flow table has written that stamp
to the timer field with the key line, so the timer port writes no field,
and a visit never reads a key line older than its entry.

Completed blocks wait in a write queue of eight lines and leave in order.
Every line is a whole block, so a block is written once per use.

Each block of a chain costs one memory latency, because its link is known
only when it arrives. The two chains of a fired tick are walked at once, up
to eight chains are walked together, and a tick fires whenever two walk
registers are free rather than when the last walk has ended. The detach
hands the tick's tail entries to a tail register of the walks, which the
entry queue serves ahead of the block lines, so a tail is never read from
memory. A block is read only while no line of it waits in the write queue,
because its tick can fire in the cycles after the append that completed
it. A block read carries its walk number in its tag and
lands in a line queue of eight, whose place is reserved when the read is
issued, so a response is never refused. The line queue and the entry queue
behind it serve the walks in arrival order, since the entries of different
chains are independent.

A block read that returns an error is issued again, up to three times. A
walk whose block stays unreadable ends there, and one error record (memory
error 6) gives the entries left in its chain, taken from the chain's entry
count less the entries already walked. A pop of the free chain that stays
unreadable gives up the rest of that chain, with an error record of count
0. A record read error drops its entry.

A table clear empties the write queue and the tail register. Every head is
then empty, tail fill included, so no tail entry from before the clear is
handed out, and the first block of a tick after the clear links to no
block.
A clear starts no walk read and no new pop of the free chain. A read in
flight after the clear's cycle, including a pop retried in that cycle, is
waited for and its data dropped, and the clear stays busy until it has
answered. A response that comes in the clear's own cycle is dropped, and its
read ends there unless it is a pop that is retried.

A visit holds one of 64 visit registers from its record read to its outcome.
Its record read holds one of 32 read tags from its issue to its last line,
so the visits that wait for their tasks don't hold back the reads. The
outcome is computed in a pipeline of 19 stages: the record's last time in
one, the deadline in two, then the tick distance as a restoring division by
the tick period with one quotient bit per stage, so no divider sits on a
signal and one visit leaves per cycle.
The distance is then bounded by the span ages and the horizon. Tasks by
slot and re-arms are picked from the visit registers by priority encoders.
A picked re-arm waits in one arm register, so the pick does not sit on the
head RAM's address.

Ownership is kept without locks. An entry is live while its slot's key line
is valid and holds its flow ID and its stamp. Each slot notice marks every
visit of its slot, and a marked visit never arms. Visit arms and notice arms
meet at the head pipeline's handshake, where the mark is checked, also for a
re-arm that waits in the arm register. A notice is taken only after the
write that made it has entered the memory queue, so a visit read issued
after the notice sees the new owner's key line and stamp.

A sweep starts at every change of the load number. It waits for the visits
in progress to finish and for 4,097 ticks to fire. It then waits for the
walks still in progress, for the entries they queued to start their visits
and for those visits to finish, and then sets the load floor that the loader
checks.

6 Memory interface
==================

``hd_mem`` is the only HBM master. Write-backs go ahead of reads, and context
traffic goes ahead of segment and timer traffic, which keep a guaranteed
share. Every accepted write sits in an address-matched queue until its write
response, every read is compared with it, and a matching read is answered
with the queued data merged in order. Two writes to one line are never on the
bus together. A write error response poisons its line address, so a later read
can't return the stale record. The poisoned table keeps, for each line, the
byte lanes of its failed writes, which are read back from a small RAM of the
strobes each entry sent, and a successful write clears only the lanes it
carried. The read takes the error path and the flow is untracked until every
such lane is written successfully.

Every client port of ``hd_mem`` ends in a request slice of two entries
(``hd_order_slice``), and a request is accepted when its slice takes it. A
slice's ready is a register and its output comes from registers, so no
ready of the arbiters, the write queue or the read slots reaches a client,
and a full slice still takes a request in every cycle in which it gives one
to the arbiters. The slices keep the order that the queue needs by line. A
write leaves its slice only after every older write to its line that
another slice holds, and a read only after every older write to one of its
lines. Of two writes to one line accepted in one cycle, the one of the lower
client (in the order context, table, write-back, segment, timer) goes first,
and a read accepted in the cycle of a write to one of its lines goes after
it. A read may still pass an older read, and a newer write may pass a read,
which the rules above allow. Each response leaves its port through a
register slice. A request reaches the arbiters one cycle after its accept
at the earliest, and a response reaches the client one cycle after the
port's pick, so every answer comes two cycles later than it would without
the slices.

A read holds a slot of its pool from acceptance until its last line is
delivered. Finished slots are delivered in any order, because every client
tells its reads apart by tag, so a context read waits only for its own HBM
latency. The flow table keeps at most 64 context reads outstanding, which is
within the 64 slots of the context pool.

The write issue, the read delivery and the write responses each pick one of
128 requesters per cycle in round-robin order. Their arbiters carry the
requester's line or fields up the arbiter tree with the grant, so no select
by the grant index follows the pick. The issue requests are registered from
each entry's next state. Each read slot registers from the next cycle's
credits whether its client will have room for its lines, alone and after a
take of one to four lines, and the previous cycle's pick selects between
them, so no path within a cycle runs from the pick back into the requests.
The block decrement that the conflict check of a wrapping read needs is split
over the two issue stages. The first registers which groups of four block
bits are zero, and the second takes the borrow from them. These choices do
not move any outcome by a cycle.

7 Reassembly
============

Each direction keeps its scan point with 32-bit wrap, compared by signed
difference. A segment must lie in the window the other direction advertised.
An in-order segment is scanned from the scan point on. A segment wholly below
the scan point is a retransmission and is forwarded. A segment above the scan
point is to be held in the segment store (256K chunks of 256 bytes in HBM,
with an on-chip holder table of 16K flows of up to eight runs, at most eight
holes and 1 MB per flow, eviction of the largest holder with exactly one
event, and read-back two frames ahead of the lane, three where held frames
overlap). The engine offers such a
segment to the store and completes its task without the frame once it is
held, or drops the frame when the store refuses it. An in-order segment of a
flow with a holder is offered to the store before it is scanned. When the
store answers RUN, the lane keeps the task, and with it the cell's
reference, until the END delivery, and scans the read-back frames between.

A context in a handshake state neither holds segments nor retains bytes, so
a SYN flood can't take room in the segment or retained store, and the
half-open table needs no span or holder of its own. The payload of a SYN or
SYN-ACK is not scanned and does not move the scan point. By
POLICY.SYN_DATA_VERDICT the frame is forwarded with its payload removed, its
lengths and checksums rewritten by ``hd_egress`` as for a segment below the
acknowledgement point, or dropped, with a SYN-data alert either way. A Fast
Open client then sends those bytes again after the handshake, and they are
scanned in order. A SYN-ACK whose acknowledgement is not the initiator's
ISN plus one is dropped with an alert, because the responder can't have
received the removed bytes through the block. A data segment above the scan
point of a flow that is not yet ESTABLISHED is dropped and counted, and so
is one above the scan point of a parked context, which waits in the
half-open table for its insert. ``hd_tcp`` decides all of these from the
context alone, so none adds a request or a cycle to the lane.

The direction that sent the handshake's SYN is kept while the flow is in a
handshake state, in bit 2 of the key line's flags byte (set when direction
1 is the initiator). It is taken from the SYN, or from a SYN-ACK that opens
the context, and cleared when the handshake completes, so no record in HBM
carries it. Only a segment of the initiator completes the handshake, and
only a SYN-ACK of the responder sets the responder's ISN. A repeated SYN-ACK
with the ISN already held keeps the responder's scan point, so the bytes
scanned after the first are not scanned again. The comparisons of the
direction with the initiator and of the SYN-ACK's sequence number with the
held ISN are registered in stage 1 of ``hd_tcp``, so stage 2 sees one more
flag in each condition. The window and acknowledgement tests need only the
sign of a sum and whether it is zero. Stage 1 keeps the low half of each sum
with the borrow it passes up and the high half for every borrow, and stage 2
selects.

The rules for the segment store, settled ahead of its RTL, are these. On
overlap the first-arrived data wins. Overlapping bytes are compared when both
copies are in the frame store, and a difference raises a conflict alert and
drops the later frame. An in-order segment that overlaps held frames is
compared with one held frame at a time: the frame is read back, compared and
its pages freed, and it is read again when the lane reaches it, so a segment
that overlaps up to 64 held frames needs at most one read-back at a time and
can't deadlock the frame store. Bytes already forwarded below the scan point
are compared with a retained copy (section 7.1). This closes the evasion in
which the receiver discards a first copy that the block scanned (section 10).

7.1 Retained copy
-----------------

Every TCP payload byte forwarded at or above the scan point is also written
to the retained store, a region of 4 KB pages in HBM, and kept until the
other direction acknowledges it. The acknowledgement point of a direction is
the highest acknowledgement number carried by an accepted segment of the
other direction. It only moves forward and never passes the direction's scan
point, and the bytes between it and the scan point form the direction's
retained span. The rules of this section are settled. The retained store is
built as the unit ``hd_ret``, and ``hd_egress`` removes payloads as the
Hiddenite-DPI Interface specification gives in section 3.7. The engine
applies the rules as the subsection Engine side below describes.

Byte classes
~~~~~~~~~~~~

A segment that carries ACK is checked first. When the other direction's ISN
is known and the acknowledgement lies above that direction's scan point, the
segment acknowledges bytes that were never forwarded. It is dropped, counted
in ACK_AHEAD_DROPS and changes no state. A segment that is dropped by any
rule moves nothing, its acknowledgement included. This holds for a segment
that the segment store refuses as well, because its acknowledgement never
reaches the other direction's sender, which then still counts those bytes as
unacknowledged and may send them again, so their copy must stay. The
acknowledgement of a segment that is forwarded, whole or stripped, or held,
moves the acknowledgement point when it lies above it.

The bytes of a segment below its direction's scan point are then treated as
the table below gives. The first row that matches applies. A stripped
segment is forwarded with its payload removed (Interface specification,
section 3.7), and STRIPPED counts the segments that lost at least one byte.
A segment with no payload is forwarded unchanged. A stripped segment changes
no state of its own direction.

============================================== ===============================================
Segment                                        Action
============================================== ===============================================
one byte, seq equal to the scan point minus    stripped without comparison (keep-alive probe),
one                                            counted in STRIPPED
starts below the acknowledgement point         stripped without comparison, counted in
                                               STRIPPED
starts at or above the acknowledgement point   its bytes below the scan point are compared with
                                               the retained copy (table below)
============================================== ===============================================

A segment that starts below the acknowledgement point and ends above it is
stripped too, so that no byte that the copy can't check leaves, even after a
forged acknowledgement. A legitimate retransmission of that kind draws an
acknowledgement from the receiver, after which the sender's next
retransmission starts at or above the point and is compared.

The outcomes of a comparison are given in the table below. A conflict alert
carries the segment's own sequence number and payload length.

====================================== ========================================================
Comparison                             Action
====================================== ========================================================
every byte equal                       the segment goes on as if not compared (an in-order
                                       segment is then scanned from the scan point)
a byte differs                         conflict alert, segment dropped, counted in
                                       RETAIN_CONFLICTS, no state change
16 comparisons already in progress     segment dropped, counted in RETAIN_BUSY_DROPS, no
                                       state change
HBM read error                         forwarded, compared range announced in a gap alert,
                                       counted in MEM_ERRORS
====================================== ========================================================

The bytes of an in-order segment from the scan point on are appended to the
span. The span is bounded by RETAIN_WINDOW, counted in pages touched: the
pages of 4,096 sequence numbers from the one holding the acknowledgement
point to the one holding the segment's last byte, (((end - 1) >> 12) -
(ack >> 12)) mod 2^20 + 1. Because RETAIN_WINDOW is at most 255, two live
pages never share a page-table entry. An in-order segment that would pass
RETAIN_WINDOW is dropped and counted in RETAIN_WINDOW_DROPS, and one that
needs a page or a retainer when none is free is dropped and counted in
RETAIN_FULL_DROPS. Neither changes any state, and the sender retransmits.
Ingress never waits for the store. Of RETAIN_PAGES pages and retainers,
RETAIN_PAGES - 1 are usable, because page 0 and retainer 0 are never used.

Held segments are retained when the lane delivers them at read-back, not
when they arrive, and their bytes are appended like in-order bytes. A
read-back frame is always delivered. When its bytes would take the span
past RETAIN_WINDOW, the acknowledgement point first moves up by whole pages,
just far enough for the frame to fit, and the pages below it are freed.
Each such move is counted in RETAIN_SLIDES, and later retransmissions below
the moved point are stripped.

A direction whose span is not empty is released when its acknowledgement
point has not moved for RETAIN_AGE x 16 wheel ticks. The state line keeps
bits [11:4] of the wheel position at which the point last moved or the span
became non-empty, and a visit releases the direction when the current bits
[11:4] less that value, modulo 256, are at least RETAIN_AGE. The release
therefore comes between 16 RETAIN_AGE - 15 and 16 RETAIN_AGE ticks after
the point last moved, later only by the wheel's own backlog, because the
wheel places the flow's entry no later than that tick. The visit releases
each aged direction through a control task: its acknowledgement point moves
to its scan point, its pages and retainer are freed and exactly one release
record is written for it, counted in RETAIN_RELEASES. Later retransmissions
of its bytes are stripped. A flow's spans are freed without a record when
its record is deleted.

State line
~~~~~~~~~~

The state line holds, per direction, the retainer, the page that holds the
scan point and the distance from the acknowledgement point to the scan
point, so an append reads nothing from HBM. These fields and the age tick
take 136 bits, which the 512-bit line could not hold as it stood. Room is
made by three changes: the window edge is replaced by the advertised window
(the edge is the acknowledgement point plus the window shifted by its
scale), the byte count is not stored because the stream offset of the scan
point gives it, and the last time is kept in units of 1,024 ns.
``hd_state_line_t`` has this layout, and the Interface specification gives
it in section 4.2 with the flow-end byte count and last time that follow
from it.

Store layout and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The region at RETAIN_BASE (4 KB aligned) holds RETAIN_PAGES pages of 4 KB,
followed by one retainer of 1 KB for each page. Page p is at RETAIN_BASE +
4,096 p and retainer r at RETAIN_BASE + 4,096 RETAIN_PAGES + 1,024 r. A
retainer is a page table of 256 entries of 4 bytes. Entry e holds the page
of the sequence numbers whose bits [19:12] equal e in bits [19:0], with bit
31 set when valid, so a byte is found by arithmetic and never by a walk.
Page 0 and retainer 0 are never used, so 0 in a state-line field means none.
The scan page is always taken from the state line and never from the table,
so its entry is written only when an append moves the scan point to a later
page. An append that opens a span or stays in its scan page writes no entry,
and a minimum-size segment then needs one HBM write besides its context.

The registers RETAIN_BASE, RETAIN_PAGES, RETAIN_WINDOW and RETAIN_AGE
(0x110 to 0x120), the counters 48 to 55 and the release record of kind 6 are
specified in the Hiddenite-DPI Interface specification, sections 8.1, 8.2
and 5.3. ``hd_host`` holds the registers and counters and merges the release
records with the other event sources.

Retained store unit
~~~~~~~~~~~~~~~~~~~

The ports of ``hd_ret`` are listed in the table below. Each engine has its
own request port, and requests are taken at one per cycle from all engines
and the age port together.

================ ========================= ============ =========================================
Port             Interface                 Peer         Use
================ ========================= ============ =========================================
req              hd_ret_req_if.store       hd_tcp       append, compare, acknowledgement,
                                                        give-back and release, per engine
age              hd_ret_age_if.store       hd_age       release of a direction aged out, after
                                                        its control task let go of the span
frame_rd         hd_frame_rd_if.client     hd_pbuf      frame bytes for appends and comparisons
mem              hd_mem_if.client          hd_ret_mem   pages and page tables
events           hd_event_if.src           hd_host      release records
retain_base,     inputs                    hd_host      RETAIN_BASE, RETAIN_PAGES, RETAIN_WINDOW
retain_pages,
retain_window
clear            input                     hd_host      table clear, which frees every page and
                                                        retainer
stats            output                    hd_top       counter increments
================ ========================= ============ =========================================

A request carries the cell, the operation, the direction's span fields and,
for an append or a comparison, the sequence range and the frame handle with
the frame offset of its first byte. An acknowledgement carries the new
acknowledgement point. Every response names its cell and gives one of the
outcomes of the table below. Responses of one engine can return out of
request order, at most one in a cycle. An engine sends one request of a
flow at a time and keeps the frame in the frame store until the response.

=========== ======================================================================
Outcome     Meaning
=========== ======================================================================
DONE        appended, acknowledged, given back or released; the response gives
            the new retainer, scan page and acknowledgement distance
EQUAL       the compared bytes equal the retained copy
DIFFER      a compared byte differs from the retained copy
WINDOW      the append would take the span past RETAIN_WINDOW pages
FULL        the append needs more pages than are free, or a retainer when none is
            free
BUSY        16 comparisons are queued or in progress
ERROR       an HBM read of the comparison ended in an error, or a page-table
            entry it needed was not valid
=========== ======================================================================

A give-back (RET_UNDO) takes back the last append of a direction whose
segment was then dropped. It carries the span as the append answered it
(retainer, scan page and distance of the answer, and the scan point at the
end of the appended bytes), and the appended bytes as sequence number and
length. The span before the append ends at that sequence number and has the
distance less the length. When that distance is 0 the append opened the
span, and the give-back frees the retainer and every page of the span. When
it is not, the give-back frees the pages above the old scan page, the last
of them the scan page of the request, and answers the old span, whose scan
page it reads from the page-table entry that the append wrote for it. An
append that stayed in its scan page has nothing to free, and its give-back
answers the old distance. The page-table entries of the freed pages are left
as they are. No later request reads an entry above the scan page, and the
next append that reaches them writes them again. The engine sends no other
request of the flow between the append and its give-back.

When the line that holds the old scan page's entry can't be read, the
give-back frees the whole span with its retainer, as an acknowledgement up
to the scan point would, and answers an empty span. Pages whose entries
were lost leak as in any free walk.

A request passes an intake register and a decision stage. The decision
answers WINDOW, FULL and BUSY at once, answers an acknowledgement that frees
no page, and takes an append's pages and retainer, so requests are decided
at one per cycle unless an append waits for its pool (below). Appends then
go to a write side and the other requests to a read side, each with its own
job queue. Requests wait after reset and after a table clear until both
allocators have swept their bitmaps and both pools are full. A table clear
must come while no request is in progress, as the start-up procedure of the
Interface specification, section 10.1, has it.

The decision takes requests in the order they reach the intake, which is
not the order of their frames at ingress. Each flow's frames wait for its
earlier frames in the engines, so one flow can lag another by several
microseconds when its frames are compared with the copy. An acknowledgement
that frees pages can therefore be decided after an append of another flow
that arrived later, and that append is answered FULL when no page is free
at its decision. A test that needs a fixed order across flows must wait
until the earlier frames have left the block.

Pages and retainers come from two allocators, each a bitmap of three levels
searched by priority encoders: 64-bit words in on-chip RAM, a summary RAM
whose line holds the free flags of a group of 64 words, and a flop per group.
At 1M pages each bitmap is 16,384 words in 256 groups, and the two take
256 KB of word RAM and 4 KB of summary RAM, with 512 group flops. A word is
checked out into flops and gives one index a cycle. An operation on a word
reads and writes its summary line beside the word, and the search reads the
line of the first group with a flag through a second read port, in the cycle
after it picks the group. The line it reads can still show a word whose
checkout is less than three cycles old, so the search masks the words
checked out in those cycles. A pool of 16 pages and
one of 16 retainers are kept filled, one a cycle each, so one append can
take up to five pages at once. A freed page or retainer goes straight back
to its pool when the pool has room, and to its bitmap otherwise. This
matters when every append opens a span and every acknowledgement empties
one, because frees then leave single free bits scattered over many words,
and an allocator that collects them one checkout at a time falls behind the
appends. An append whose pool is short while its bitmap still holds a free
index waits at the decision for the refill, and FULL is answered only when
no page or no retainer is left. In ``ret_churn``, 20 engines open and empty
spans of 6-byte appends at 0.50 appends per cycle, and no append is answered
FULL.

The write side streams appends without a gap between frames. It reads each
frame from the first beat that holds payload, or from beat 0 when the
payload passes the frame's first page, because only beat 0 of a page
returns the next page. It writes the page-table entries that the append
needs (the old scan page's and those of its new pages other than the last),
then the payload as masked lines, one a cycle. A payload that ends in its
first beat is written as one line in the cycle that beat is taken, and the
next append starts in the cycle the last one ends. It answers DONE once the
last write of the append is accepted by ``hd_mem``, so a later comparison
reads the new bytes. For payloads of 1 to 10 bytes from 20 engines,
``ret_rate`` measures 0.60 appends per cycle, and ``ret_rate_open``, in which
every append opens a span, also 0.60. The need at 148.8 Mpps is 0.35.

The read side has four readers, and jobs go to the first idle one. Each
reader runs one job at a time with eight of the unit's 32 read tags, so
comparisons and frees of different flows overlap their HBM reads. A
comparison reads the page-table entries of its pages other than the scan
page, then streams its data lines through the reader's ring of eight tags
and compares them with the frame's bytes, so it takes two HBM round trips
plus its lines. An acknowledgement that frees
pages, a give-back or a release walks the freed pages one a cycle, reading a
page-table line only when the walk enters it, and answers after the walk.
Its answer waits for those reads, because a later append may write the same
entries. A freed span's retainer is freed after its pages. The write side and the readers share the frame read port beat by beat in
turn, and each response goes back to the one that asked. The readers'
responses, frees and release records leave one of each a cycle.

``hd_ret_mem`` shares the segment port of ``hd_mem`` between ``hd_seg`` and
``hd_ret``. A registered turn gives the port to one store in each cycle, so
neither store's request steers the other's. The turn passes when the other
store has a request and the port is not stalled, which alternates two busy
stores cycle by cycle and keeps a stalled request on the port until it is
taken. A store that starts a request while the other holds the turn without
one waits one cycle. Each response is steered by the top bit of its tag,
which is clear for ``hd_seg`` and set for ``hd_ret``.

``hd_pbuf`` serves the store's frame reads as the last reader of its engine
arbiter, beside the engines and the segment store, so they never take a
cycle from ingress writes or egress reads.

Release by age
~~~~~~~~~~~~~~

``hd_age`` judges the spans at every visit of a flow from the state line it
reads. A direction whose retainer is not 0 is aged when bits [11:4] of the
wheel position less its acknowledgement tick, modulo 256, are at least
RETAIN_AGE. The visit then sends a control task of kind TASK_RET_AGE by slot,
unless the flow is due for expiry or a new load number, which go first. A
younger span places the flow's entry at the first tick at which it ages,
when that comes before the expiry.

The engine checks the age again on its own context with the wheel position
that ``hd_age`` exports (``ret_tick``), empties each aged span and returns
the spans it let go in its completion. ``hd_bind`` passes them to ``hd_age``
with the control outcome. ``hd_age_release`` keeps them by visit and sends
one request per released direction on the age port, and ``hd_ret`` frees the
pages and the retainer and writes the release record. A visit re-arms only
after its requests are taken, so a store that stalls its age port can hold
at most one entry per visit. A table clear drops the waiting requests,
because the store frees every page itself, and also the spans of a control
outcome that comes in the clear's own cycle.

A span that becomes non-empty after its flow's last visit is seen only at
the next visit. For an established flow that visit comes within the closing
timeout, which caps every arm, so such a span can be released later than
16 RETAIN_AGE ticks after it started.

Engine side
~~~~~~~~~~~

``hd_tcp`` classifies each segment and gives the lane the line that follows
from it, which assumes that every request of the segment succeeds. The lane
sends the segment's requests one at a time and keeps the task, with its frame
and the cell's reference, until each answer has come. The order is the
comparison of the bytes below the scan point, the append, the segment
store's advance of a holding flow, and last the acknowledgement of the other
direction, which is sent only when that direction has a retainer. A drop by
either store ends the sequence, and the record keeps its old line. Otherwise
the line is taken whole, with the retainer, scan page and distance from the
answers, and the segment is then scanned. An acknowledgement can't drop its
segment, so the lane goes on to the scan once the request is taken and waits
for the answer only before the verdict. The two lanes of an engine share
its request port through one output register. An acknowledgement tick is
stamped with the wheel position that ``hd_age`` gives every engine.

The append goes ahead of the advance, so an in-order segment of a holding
flow that the retained store refuses for RETAIN_WINDOW or FULL is dropped and
counted like any other in-order segment before a held frame is read back,
and its held frames stay held. When the advance then answers CONFLICT, the
append is taken back. If it stayed in the scan page of an existing span, the
old line stands, because the bytes written past the scan point lie outside
the span and the next append writes over them. Otherwise the lane sends a
give-back (RET_UNDO) for the appended bytes and takes the span fields of its
answer into the record. The span then holds exactly the bytes it held before
the append, so later retransmissions of them are still compared.

A span sent to the store ends at the last byte below the scan point: a FIN
that has taken effect is left out of its scan point and its distance, so
the store's page walk never passes the data. A FIN adds one to the distance
in the state line. The span carries a FIN bit, which the store adds to the
scan point of a release record, so the record gives the direction's scan
point with its FIN. An acknowledgement of every byte up to the FIN empties
the span and frees its retainer, and the distance of 1 that is left holds
no page.

When an append of a read-back frame is refused for RETAIN_WINDOW, the lane
moves the acknowledgement point up by the smallest whole number of pages
that lets the frame fit, never past the scan point, and appends again. When
the append is refused once more, or for FULL, the frame is delivered without
its copy: the span is released and starts again empty at the new scan
point, so later retransmissions of those bytes are stripped. A skipped range
from the segment store does the same.

No SYN payload reaches the retained store, because the payload of every SYN
and SYN-ACK is removed or dropped (section 7). A segment after which its
flow is still in a handshake state has its in-order bytes scanned without
an append, so its direction keeps no span.

A teardown by FIN, RST or expiry, or a flow that becomes untracked, releases
each direction's span with RET_RELEASE before the write-back, without a
record. A RETAIN_AGE control task from ``hd_age`` checks each direction
against RETAIN_AGE with the current wheel position, empties the span of each
aged direction in the state line, and returns the span in its completion, so
that ``hd_age`` releases it through the age port after the context lets go.

The engine counts ACK_AHEAD_DROPS, STRIPPED and RETAIN_SLIDES, and also
RETAIN_WINDOW_DROPS and RETAIN_FULL_DROPS, because only the lane knows
whether a refused append drops its segment. It also counts SYN_DATA,
SYNACK_DROPS, EARLY_DATA_DROPS and PARKED_DROPS. RETAIN_BUSY_DROPS,
RETAIN_CONFLICTS and RETAIN_RELEASES come from ``hd_ret``. The unit tests
``engine_ret_classes``, ``engine_ret_ack``, ``engine_ret_window``,
``engine_ret_wrap``, ``engine_ret_teardown``, ``engine_ret_hold``,
``engine_ret_syn``, ``engine_ret_fin`` and ``engine_ret_undo`` answer the
engine's requests from a scripted store that keeps the retained bytes by
sequence number, check each request against the expected one and its frame
bytes, and check that the frame is still held when each answer comes.

``engine_ret_rate`` runs 16 flows on one engine with 64 B frames of 10
payload bytes, every ready high and the store answering after fixed delays.
With payload in both directions, every frame also acknowledges all bytes of
the other direction, so it sends an append and an acknowledgement. Line rate
needs 114 cycles per frame and lane (148.8 Mpps over 40 lanes at 425 MHz),
which the test checks. Its results are listed in the table below. The answer
times of ``hd_ret`` itself under load are not measured.

=============================== =================== ============================
Store delays (append, other)    Payload             Cycles per frame and lane
=============================== =================== ============================
12 and 4 cycles                 one direction       61.1
12 and 4 cycles                 both directions     63.9
40 and 40 cycles                one direction       89.6
40 and 40 cycles                both directions     111.4
=============================== =================== ============================

Payload removal
~~~~~~~~~~~~~~~

``hd_egress`` strips a frame released with its strip bit set. Every frame
crosses one pipeline of nine stages as a unit: an ordinary beat is a unit of
its own, and a stripped frame is the unit of its header beats, up to four,
while its payload beats are read and dropped. The TCP checksum is summed
afresh over the pseudo-header and the TCP header, so no payload byte is
needed, and the IPv4 checksum is updated for the new total length. All
stages move together, so frames keep their order at one unit a cycle, and every beat takes nine cycles more to leave. A stage holds at most two adder levels. ``egress_strip_rate`` measures
0.54 stripped frames of 64 to 128 B a cycle against the 0.35 of 148.8 Mpps.
The checksums of every stripped frame are checked by the testbench's own
reference and, in ``egress_strip``, by Scapy.

State
~~~~~

``hd_ret`` and ``hd_ret_mem`` have a testbench of their own with a
reference model. The engine side is built and has its own unit tests.
``hd_top`` places ``hd_ret`` with a request port from each engine, the age
port from ``hd_age``, a frame reader of ``hd_pbuf`` and the segment share of
``hd_mem`` through ``hd_ret_mem``. The store's start-up and clear sweeps
hold STATUS.CLEAR_BUSY like those of the segment store.

7.2 Segment store boundary
--------------------------

The segment store ``hd_seg`` holds the segments that arrive above the scan
point, reads them back when the scan point reaches them, and evicts the
largest holder when the segment region runs low. It is built as its own unit
and connected in ``hd_top``. Its ports are listed in the table
below. Each port marked per engine is an array of 20 interfaces, one for each
engine.

================= ========================= ============ =========================================
Port              Interface                 Peer         Use
================= ========================= ============ =========================================
hold              hd_seg_hold_if.store      engine lane  hold request and its outcome, per engine
flow              hd_seg_flow_if.store      engine lane  scan-point advance, eviction and release
                                                         of a holding flow, per engine
deliver           hd_seg_dlv_if.store       engine lane  read-back frames, skipped ranges and the
                                                         end of a run, per engine
frame_rd          hd_frame_rd_if.client     hd_pbuf      frame beats for the copy and the compare
pbuf_wr           hd_seg_pbuf_if.seg        hd_pbuf      page reservation and frame write for the
                                                         read-back
page_free         hd_page_free_if.src       hd_pbuf      second page-free port
mem               hd_mem_if.client          hd_mem       segment port (chunk writes, read-back)
slot_task         hd_slot_task_if.src       hd_ftab      second task-by-slot port
ctl_done          hd_ctl_done_if.dst        hd_ftab      outcome of those tasks
events            hd_event_if.src           hd_host      eviction events
note_*            input (five signals)      hd_bind      slot that a taken insert gave to a
                                                         holding flow (holder, flow ID, slot)
segment_base      input                     hd_host      SEGMENT_BASE register
segment_chunks    input                     hd_host      SEGMENT_CHUNKS register
evict_watermark   input                     hd_host      SEGMENT_WATERMARK register
time_ns           input                     top port     time of eviction events
stats             output                    hd_top       counter increments
================= ========================= ============ =========================================

The segment region is ``segment_base`` plus 256 B per chunk, so chunk c
starts at line (segment_base / 64) + 4c. The allocator hands out only the
chunks below ``segment_chunks``, taken in whole words of 64, and its free
count covers those chunks alone. A held frame takes its chunks in
frame order and writes only the beats that its frame length uses, with the
byte strobes of the last beat. The frame's record (sequence number, payload
length and offset, frame length, TCP flags, arrival time and arrival rank)
and the chunk chain are kept on chip, indexed by the frame's first chunk. A read-back
reads a frame only after the last write of its copy has been accepted by
``hd_mem``.

Holding
~~~~~~~

A hold request carries the cell, the holder index from the state line (or
none), the slot and flow ID, the direction, its scan point, the segment's
sequence range, its FIN bit and the frame handle and record. Every sequence
number is compared as its offset from that scan point, so the rules hold
across the 2^32 wrap. Each engine port holds one request in a register and
is ready again once the holder pipeline has taken it, and the pipeline takes
one request per cycle from all engines together. The outcome returns to the
asking engine, always accepted, six cycles after the pipeline takes the
request, so at least seven cycles after the port accepts it, unless the hold
walks its run (below). Every response names its cell. The outcomes
are listed in the table below. A held frame leaves the engine's ownership at once. The
engine completes its task without a frame, and the store frees the frame's
pages after the copy. The engine raises the unchecked-overlap alert itself,
because it holds the key.

================= ============================================================
Outcome           Condition
================= ============================================================
HELD              placed in a run; the response gives the holder index
HOLES             the segment would make a ninth run of the flow
BYTES             the flow's held payload would pass 1 MB
SHARE             fewer free chunks than the frame needs plus the chunks
                  promised to queued copies plus one largest frame (38
                  chunks), or 120 frames waiting for their copy, 9 moves
                  waiting for the holder buckets or four holds waiting for
                  a walk of their run (when the hold needs one) when the
                  pipeline takes the hold (the segment write share
                  exhausted)
TABLE             a new holder is needed, the holder table is full and the
                  largest holder has fewer than 64 chunks
UNCHECKED         the segment touches more than two runs, or overlaps a run
                  of more than 64 frames
================= ============================================================

Runs of a flow are kept sorted by their start offset, eight at most over
both directions, so the number of runs is the number of holes. A segment
joins a run when it touches or overlaps it, and goes after every frame of
the run that starts at or below it, so the run stays in start order and the
read-back compares each frame with its neighbors. A segment that reaches
both neighboring runs joins them into one run. Otherwise it opens a new
run. A dropped segment changes no state, and its frame stays with the
engine.

The holder entry keeps only the first and the last frame of each run. A
segment that starts before a run's first frame, at or after its last
frame's start, or inside a run of two frames is placed in one pass, and so
is one that joins two runs from the back of the first or from in front of
it. A frame placed in front of a single run keeps its successor in the
next-frame RAM, where a later insertion behind it can replace it. Any other
frame placed before an existing frame keeps its successor in its own
record, because its S4 writes the link to it from its predecessor in the
same cycle.

A segment that starts inside a run of three frames or more, or inside the
first of two runs that it joins, needs the frame that will precede it,
which the entry does not keep. S4 then answers nothing and hands the hold
to the run walk (``hd_seg_walk``), which holds four such holds. The walk
reads the run's frame records from its first frame, one frame every two
cycles, in cycles in which the read-back walker reads no record, and stops
at the first frame that starts above the segment. It reads at most 64
frames, because a run of more frames that the segment overlaps is refused.
When the frame found before that one keeps its successor in its record, the
walk moves that link to the next-frame RAM, and for a segment that joins two
runs it links the first run's last frame to the second run. These writes
take cycles in which S4 writes no record or link, and the op arbiter takes
no op while one waits. The hold then returns to the pipeline as a request
of its own, naming the frame found and its successor, and S4 places the new
frame between them.

The holds are walked one at a time in their order. A walk that reads n
frames answers its hold 2n + 8 cycles after its first pass leaves S4, plus
up to two cycles of link writes, the wait for the op arbiter, the cycles
in which the read-back walker reads a record, and the walks of the holds
ahead of it. A walk of 64 frames thus takes at least 136 cycles.
``make test T=seg_inside_run`` answers its walked holds of two to seven
frames 12 to 33 cycles after their first pass leaves S4. While a hold waits
for its walk, its holder is locked. An op on a locked holder is passed over
by the op arbiter and offered again on its next turn, so the ops of other
holders keep their rate.

Read-back and overlap
~~~~~~~~~~~~~~~~~~~~~

An engine sends at most one hold or flow request per flow at a time and
waits for its response, and for END after a RUN, before the next. An engine
sends an advance request when a flow with a holder takes an in-order
segment. The request gives the direction, the segment's range, its frame
handle and its payload offset. The frame must stay in the frame store until
the response, because the store reads its bytes. When no run of the
direction starts at or below the segment's end, the answer is NONE. When
runs start at or below the end but none below it, the answer is RUN at once.

When a run starts below the segment's end, the held frames that start below
the end are compared with the segment one at a time, in sequence order.
Each is read back into the frame store as for a delivery but keeps its
chunks. The comparison then reads both frames through the frame read port,
64 bytes at a time, and frees the read-back's pages before the next frame is
read back. The first difference ends the comparison, and the answer is
CONFLICT. The engine drops the in-order segment with a conflict alert and
leaves the flow unchanged, and the holder keeps its runs. When every
compared byte is equal, the answer is RUN. The segment is scanned to its
end, which is equivalent to scanning the held copies because their bytes
were found equal, and every run that starts at or below the segment's end
leaves the holder and is read back again.

A comparing flow holds at most one read-back in the frame store, so a
segment over 64 held frames needs no more pages than one over a single
frame, and its reservation waits behind the 1,130-page reserve like any
other. The answer goes back through the holder pipeline as a second pass of
the advance, which takes the runs or answers CONFLICT. The holder entry is
not locked in between. Its engine waits for the answer, so only an eviction
mark can reach the entry, and a mark leaves its runs alone. Advances are
taken while fewer than 25 comparisons wait for their answer, and a further
advance waits at its port.

After RUN the run's frames are written back into the frame store and
delivered to the cell in sequence order on the deliver port, at most two
frames ahead of the lane, or three for a job whose frames overlap (below).
The lane returns a credit for every frame it has
finished, naming the cell. A delivered frame carries its new handle, its
range and the number of leading bytes already scanned, which the scanner
skips. An END delivery follows the last frame once the lane has credited
every frame of the job, because a credit names only the engine and cell and
would otherwise count for the cell's next read-back. Its holding bit tells
whether the flow keeps its holder. A chunk is freed once its data has arrived. At most 12 jobs are read
back at once, comparisons included, and a reservation that would leave fewer
than 1,130 free pages in the frame store waits.

Held frames that overlap are compared when they are read back
(``hd_seg_pair``). Each job keeps back, in the frame store, up to two frames
of its run that are not yet delivered, in sequence order, the lowest of them
kept and the other kept or dropped. When the next frame of the run has been
written, its common bytes with the last kept frame are compared through the
frame read port. It is then compared with the kept frame before that one
too, where it overlaps that frame and either the last kept frame was just
dropped or the earlier one reaches further. Otherwise the earlier frame's
bytes that it overlaps lie inside the last kept frame, and the two kept
frames agree on them. Of two frames that differ, the one that arrived later
is dropped, so the lane raises the conflict alert and drops it unscanned,
and each such drop counts in CONFLICTS, as a segment answered CONFLICT does.
So when the last kept frame is dropped because the next frame arrived before
it and differs, that frame is compared with the kept frame before the
dropped one as well, and is dropped itself if it differs from that frame
and arrived after it.

Frames leave for the lane in sequence order. The lowest frame kept back
leaves when it was dropped, when the run ends or a read error cuts it, when
a third frame would stay back, or when it ends at or below the start of the
newest frame, which no later frame of the run can then overlap. A dropped
frame therefore never reaches the lane ahead of a kept frame with a lower
sequence number. The store keeps the lane's scan point for every read-back
job. A kept frame that starts above it, because the frame before it was
dropped, is preceded by a skipped range up to its start, and its skip count
is taken from that point. When the last frame of a run was dropped beyond the
kept frames, the job's own scan point is set back to the lane's, so the gap
announced before the next run of that direction starts there.

A job keeps two frames back only once a frame of its run starts below the
end of an earlier one. The walker checks this when it reads the frame's
record, before it reserves pages, and the slot turns wide: it then runs
three frames ahead of its lane instead of two. At most 11 of the 12 slots
are wide at once, and a slot that would be the twelfth waits, holding at
most one frame, until another job ends. Every slot that waits for the
walker then holds at most two frames if wide and one otherwise, so with the
frame being reserved the read-back takes at most (11 x 2 + 1 + 1) x 38 = 912
pages of the 918 beside the 1,130-page reserve, and a reservation always
comes once ingress drains. Twelve wide slots could hold 950 and wait for
each other. Until a slot is wide no frame of its run overlaps an earlier
one, so it never keeps a second frame back, and the outcome of every
comparison is the same whenever the slot turns wide.

First-arrived is decided by the frame record's arrival rank, not by its
time. A flow's holds are taken one at a time in the order its frames
arrived. A frame's rank is the number of frames that the run it joins held
before it, the run's frame count after the join less one, so a frame that
joins two runs ranks above the frames of both. A run's count only grows
until the run leaves the holder whole, and a frame that overlaps held data
is placed only while each run it touches holds at most 64 frames (the
UNCHECKED rule). Every frame that it overlaps therefore lies in a run it
joins, with a rank below that run's count, which is part of the count the
new frame takes, so the new frame's rank is higher. Frames of two runs that
a segment joined never overlap each other, because the runs were apart, so
their ranks are never compared. The count saturates at 127, and a frame
placed while a run holds more than 64 frames only abuts it and overlaps
nothing. Of two frames that overlap, the one of higher rank therefore
arrived later, however long both are held, and the rank takes 7 bits. The
arrival time is kept only for the read-back descriptor.

Eviction and release
~~~~~~~~~~~~~~~~~~~~

Chunks are allocated from an on-chip bitmap of 256K bits with one summary
bit per 64-chunk word, by priority encoders. Every holder that is not being
evicted sits in the list of its exact chunk count (``hd_seg_buckets``). There
are 4,096 lists, one for each count from 1 to 4,096 chunks (1 MB of chunks),
and a holder of more chunks stays in the last. A head RAM holds the first
holder of each list, and a prev and a next RAM link the holders, so a holder
leaves or joins a list in constant time. A bitmap of the non-empty counts (64
words of 64 bits) and a summary bit per word give the highest non-empty
count through two priority encoders, each registered. A new holder joins at
the head of its list, so among holders of one count the one whose count
changed last is taken first.

When free chunks plus the chunks of the evictions in progress fall below
the watermark (``segment_watermark``, 1/16 of the full region after reset),
the head of the highest non-empty list is taken as the victim and leaves its
list. It gets a task by slot of kind EVICT with the eviction's index (0 to
11) as tag, and the task on offer stays until the flow table takes it. The engine
that runs the task sends an eviction request with the holder from its
context, or none, and the scan points of both directions. The store then delivers, for each direction in sequence order, a
skipped range for every gap followed by the frames of the run above it, and
END. The lane returns the direction's automaton to the root at each skipped
range and moves the scan point over it. Exactly one eviction event is raised,
with up to eight skipped ranges. A teardown, an untracked flow and a release
job of a refused insert (section 5.3) send a release request for a flow that
still holds segments, handled the same way, with reason 3. A task whose
flow is gone, or a context whose holder differs, frees the holder's chunks
and frames without delivery and still raises the one event. A full holder
table starts an eviction only while none is in progress and the largest
holder has 64 chunks or more.

A holder entry keeps the slot of the latest hold that carries one, and a
hold without a slot leaves it as it is. The holds of a cell whose context
waits for its insert carry no slot, so when an insert is taken for a
snapshot that names a holder, ``hd_bind`` sends the holder, flow ID and new
slot to the store (``note_*``). The note passes the holder pipeline as an op
of its own and writes the slot only into an entry of that flow that has
none. A victim without a slot at its mark gets no task until its note
comes. If its own flow empties it first (a release job of a refused insert,
an untracked flow, a read-back), its tag ends in a clean-up that finds
nothing left and raises no event.

A holder's count changes only at S4 of the holder pipeline, where its holds,
read-backs, marks and releases are decided, so at most one change a cycle
reaches the lists. Each change is queued (16 entries) as a move from the old
count to the new one, and the lists apply it as an unlink pass and a link
pass. A pass reads the head, prev and next RAMs in one cycle and writes each
of them at most once in the next, and the writes of the pass before are
forwarded to its reads. A list head is recognized by comparing the holder
with the head RAM, so its prev link is never read, and neither RAM is
cleared at reset. Holds are answered SHARE while 9 moves or more wait, which
leaves room for the seven ops in the pipeline, and a checker asserts that the
queue never overflows.

A victim is taken once the moves queued when it was wanted have been
applied. Further moves are then held off, and after two cycles without a
pass the registered encoders show the bitmap as it stands. The head read
and the unlink of the victim take four cycles, so victims are taken every
six cycles while the region stays short. A victim is therefore the largest
holder after every move queued before it was wanted. A move queued later (at
most 16, each one held frame, read-back or release) reaches only the next
choice. A victim's chunks count as free from its choice, by its list's count
until its mark reads the holder entry, so victims are taken back to back
until the shortfall is covered or all 12 tags are in use. After the drain
they still count until as many chunks have been freed, because the read-back
frees them as their data arrives. Chunks that the victim's own flow reads
back or releases before the drain leave the victim's count when S4 takes
them and count in the same way, so a victim torn down while its task waits
does not hold back the next choice. The moves of a victim between its choice
and its mark are dropped, because it is in no list. A victim whose holder is
released and given to another flow before the mark marks that flow instead.
In ``make test T=seg_deficit`` the twelve victims that a shortfall of 92
chunks needs had their tasks taken 80 cycles after the watermark was raised.

A failed chunk write or read-back turns the frame's range into a skipped
range announced like an eviction gap. The lane receives the range as a
skipped range, the store writes an eviction record of reason 4 that holds
the part of the range above the lane's scan point, and the frame is counted
in DROP_FRAMES. Its pages are freed in the cycle after its last beat is
written, so the free walker of ``hd_pbuf`` takes a chain entry that is still
being written in place of the old one. The store never stalls ingress. A
hold waits only for the arbiter, for an op in flight on its holder and for
a walk on its holder. A
hold that finds no room in the copy or move queue, or too few free chunks,
is answered SHARE and counted in HELD_DROPS, and its sender retransmits the
segment. It is never held back in the engine lane. Under an unpaced burst
of 1,514-byte holds from all 20 engines, ``make test T=seg_burst`` answered
137 holds per 1,000 cycles, and the longest wait from request to outcome was
29 cycles, against a limit of 59 (one round of the op arbiter, the pipeline
and a hazard wait). With room for only 25 waiting copies it answered 313 per
1,000 cycles, and use case 2 (``top_reasm_cut``) lost 28
holds and the hits in them, so the copy queue holds 128 frames. When holds
still waited for copy room, the same test answered 35 per 1,000 cycles and
one hold waited 917 cycles.

Synthesis of the whole unit at the slow corner missed the clock by 1,169 ps
before repair (``make synth TOP=hd_seg FLIST='rtl/common/common.f
rtl/common/prims.f rtl/seg/seg.f'``), in the read-back job queue, the chunk
allocator and the path from the holder arbiter to the holder RAM. The job
queue now carries only the run fields that the read-back uses, the arbiter
and the read-back walker register their choice before the RAM read, the
allocator no longer reads its summary at checkout, and the engine ports
have a request register each. Two later runs of the same target were
stopped by the machine's out-of-memory killer at about 5.5 GB, so the
figure after these changes is known only for the modules, each synthesized
alone by ``make synth TOP=<module>`` with the same file lists. The table
below gives their worst slack before repair. A module's ports carry a fifth
of the period as input and output delay, so a path that starts at a port
fed by a register inside the unit is shown with about 380 ps too little
slack. The room checks of the holder pipeline are registered inside
``hd_seg_hold``, the class counts take their change a cycle after the word
RAM read, and the read-back walker registers a run and the sign of its gap
before the slot acts on them. S3 of the holder pipeline registers the joined
run of a hold on its own, and S4 places it in the entry, so the run select
no longer follows the length subtractors in S3. The chunk allocator loads its
operation registers every cycle, which keeps the checkout decision off their
enables. None of these changes moves an outcome by a cycle.

The paths that still missed were then restructured. S0 of the holder
pipeline passes each run's end, last frame start and gap through one
carry-save row with the scan point, so S1 has a single adder behind every
offset. S3 forms the joined run's lengths, chunks and frames for every run
that could be touched first, and the first touched run selects among them.
The read-back walker registers the slot's run index and points while it
reads the run row, forms the sign of every run's gap before the row
select, and sums a frame's end when it takes the record. These keep every
outcome in its cycle. ``hd_seg_cmp`` registers each job before it works out
the positions and the count, which adds one cycle to every comparison. The
worst slack before repair of the paths from the ports ``result_valid`` and
``internal_valid`` to the op arbiter of ``hd_seg_hold`` ranged from -25 to
-245 ps over six runs whose changes did not touch them,
because synthesis trades slack for area where it finds room, so one figure
is only a guide.

================= =========== ==========================================================
Module            Worst slack Worst path
================= =========== ==========================================================
hd_seg_hold       -25.0 ps    from the port ``internal_valid``, a register of
                              ``hd_seg_evict``, through the op arbiter to the taken op;
                              every path between registers meets the clock
hd_seg_commit     +115.1 ps   from S3 to the joined run register of S4
hd_seg_readback   -71.2 ps    from the port ``record``, the frame record RAM of
                              ``hd_seg_records``, to the count of the write-out frame
                              queue; every path between registers meets the clock
hd_seg_read       +69.7 ps
hd_seg_write      +177.0 ps
hd_seg_cmp        +371.3 ps
hd_seg_pair       +131.0 ps
hd_seg_ports      +936.2 ps
hd_seg_chunks     +59.6 ps    from the cached word through the checkout to the
                              operation's word register
hd_seg_buckets    -484.7 ps   from the forwarded head of a list through the head
                              compare to the head RAM's write data
hd_seg_copy       +62.7 ps
hd_seg_evict      +97.5 ps
hd_seg_walk       +21.7 ps    from the walk queue's head through the job select to the
                              frame register of the walk
hd_seg_flight     +956.0 ps   from the port ``query_chunk`` through the lookup of 256
                              entries to the pending register
================= =========== ==========================================================

The row of ``hd_seg_buckets`` was taken after it replaced the classes of 64
chunks, and synthesis estimates that buffering closes its worst path with
7 ps to spare. ``hd_seg_readback`` holds ``hd_seg_read``, ``hd_seg_write``, ``hd_seg_pair``
and ``hd_seg_cmp`` with the read-back job queue and the outcome queue, so
the paths between those modules are timed there for the first time. The
paths of ``hd_seg`` itself (the events queue and the conflict count) and
of ``hd_seg_records`` are not covered by these runs. The figures of
``hd_seg_copy`` and ``hd_seg_evict`` are from before the first changes
above, which do not touch them. The rows of ``hd_seg_commit``,
``hd_seg_read``, ``hd_seg_cmp`` and ``hd_seg_pair`` alone were not taken
again after the later changes, whose paths are timed inside
``hd_seg_hold`` and ``hd_seg_readback``. These figures were taken before S3
of the holder pipeline moved from ``hd_seg_commit`` into ``hd_seg_decide``
and the request registers of ``hd_seg_hold`` into ``hd_seg_intake``. The
split moves no register and was not synthesized again. The held-frame
comparison order (the frames kept back in ``hd_seg_pair``, the wide slots of
``hd_seg_read`` and the rank in the frame record) came after all these runs
and was not synthesized either. The walker's test whether a frame starts
below the end of an earlier one is a 32-bit subtraction from the record
RAM's output to the frame start, beside the one of the same operands that
already passes a compare slot over the rest of a run. The run walk
``hd_seg_walk`` was synthesized alone after all of them, with 1,651
registers. The locked-holder check that it adds beside the hazard check of
the op arbiter in ``hd_seg_hold`` was not synthesized. The table of copies
in flight (``hd_seg_flight``) was synthesized alone afterwards, with 20,979
cells and 4,881 registers, and its row is in the table above. In place its
lookup address comes from the walker's slot select. The sequence number that
the walker and the run walk rebuild from a record's low bits was not
synthesized. It puts a 20-bit subtraction ahead of the walker's comparisons
on the path from the ``record`` port.

The unit has a testbench of its own with a reference model. ``hd_tcp`` and ``hd_engine`` use the hold, flow and deliver ports, and their
unit test plays the store with a scripted responder
(``make test T=engine_store``). ``hd_pbuf`` takes read-back frames into
reserved pages, and ``hd_top`` keeps STATUS.CLEAR_BUSY set after reset until
the store is ready, about 4,100 cycles.

A held frame is compared only with the frames its job keeps back when it
arrives, at most two. A kept frame leaves when a third frame would stay
back, so a frame that overlaps a kept frame with two or more frames of the
run between them, kept or dropped, such as the third of three small frames
nested in a large one, is not compared with it, and the bytes it shares only
with that frame are not checked.

On-chip storage
~~~~~~~~~~~~~~~

The on-chip budget of the store is 1,024 bits per holder entry and 128 bits
per chunk, counted field by field, in macros behind the RAM wrappers. At full
size that is 2 MB for the 16K holders and 4 MB for the 256K chunks (1 MB is
2^20 bytes in this section). The store as built keeps 1,146 bits per holder
entry and 168 bits per chunk and misses both figures (below). The fields of a
holder entry are given in the table below.

============ ==== ===== ===== ==================================================
Field        Bits Count Total Content and limit
============ ==== ===== ===== ==================================================
valid        1    1     1     entry in use
evicting     1    1     1     marked as a victim
slot_valid   1    1     1     a slot is known
slot         23   1     23    slot of the latest hold that carried one
flow_id      32   1     32    flow that owns the holder
dir          1    8     8     direction of the run
start        32   8     256   sequence number of the run's first frame, compared
                              with a scan point across the 2^32 wrap
length       21   8     168   from start to the furthest end, at most 1 MB
last_offset  20   8     160   start of the last frame less start, below 1 MB
first        18   8     144   first chunk of the first frame
last         18   8     144   first chunk of the last frame
frames       7    8     56    frame count, saturating at 127, zero for a run
                              not in use
chunks       19   8     152   chunks held and promised to queued copies
total                   1,146
============ ==== ===== ===== ==================================================

The state kept per chunk is given in the table below. The record fields are
used only at a frame's first chunk.

=================== ==== ============================================================
Field               Bits Content and limit
=================== ==== ============================================================
record next_valid   1    the successor is in the record
record next         18   first chunk of the successor, for a frame placed before one
record seq          20   low bits of the sequence number
record length       14   payload length
record fin          1    FIN bit of the hold
record frame_len    14   frame length, up to 16,383 bytes
record payload_off  8    payload offset
record tcp_flags    8    TCP flags
record arrival      40   low bits of the arrival time in ns
record rank         7    arrival rank in the run
next frame          18   first chunk of the successor, for the other frames
chunk link          18   next chunk of the frame
allocation bitmap   1    chunk in use
total               168
=================== ==== ============================================================

Three values are derived where they are used and not kept. A run is in use
when its frame count is not zero, because a run holds at least one frame
from the hold that opens it. A frame's direction is its run's, because a
segment joins only runs of its own direction. A frame's sequence number is
the run's start plus the difference of the kept low 20 bits and the start's
low 20 bits, taken modulo 2^20 (``frame_offset``). This is exact because every
frame of a run starts less than 1 MB after the run's start. A hold is
answered BYTES when the lengths of its flow's runs plus its own range would
pass 1 MB, a joined run is never longer than those together, and a held
segment covers at least one sequence number (payload or FIN), so the run's
last frame starts below its end. The same bound sizes length and
last_offset. Each read-back slot keeps the start of the run it reads, and
the run walk keeps its hold's offset from the run's start and compares it
with each frame's offset.

Whether a frame's copy is done is known from the table of copies in flight
(``hd_seg_flight``), not from the record. It holds the first chunk of each
copy from its hold until its last write is accepted, 256 entries in flops
filled and emptied in hold order, because copies end in that order. At most
132 copies are in flight (128 waiting, three in the copy and one last
write). A first chunk is freed only after its copy has ended, so it names
one entry at most, and a frame is read only when no entry names its first
chunk. The lookup is made with the record read and registered beside it,
and a copy that ends in that cycle counts as done. The table serves however
long a frame is held (``make test T=seg_copy_age`` reads back a frame held
across 32,838 later copies).

The rest can't be removed without changing behaviour at the ports. In the
holder entry the eight runs alone take 1,088 bits. Their starts carry the
whole sequence space, first and last let a hold be placed at either end of
a run in one pass, and the chunk count includes chunks promised to queued
copies. The room check of a hold does not see the holds still in the
pipeline ahead of it, so a count of 2^18 chunks can't be ruled out and the
count keeps 19 bits. The entry meets its budget only with runs of at most
120 bits, which none of these fields allows.

The chunk state keeps each frame's successor in one of two places and the
frame length. A successor kept in the chunk link of the frame's last chunk
would save 37 bits, but that chunk is taken by the copy, every fourth beat,
after S4 has placed the frame. S4 writes the link of a predecessor whose
copy may still be running, and the run walk reads one record per frame
every two cycles, so S4 would wait for copies or the walk would follow
every frame's chunk chain (up to 64 reads). The frame length can't be taken
from the payload offset and length, because Ethernet padding and any other
bytes after the IP payload are carried to egress (Hiddenite-DPI Interface,
section 3.1). With both changes the chunk state would take 117 bits.

A frame record keeps the low 40 bits of the arrival time, and the read-back
rebuilds the upper bits from the present time, so a frame held longer than
2^40 ns (about 18 minutes) comes back with a time that is wrong by a
multiple of 2^40 ns. The time orders nothing, because first-arrived is
decided by the record's arrival rank (Read-back and overlap).

The stores at full size are given in the table below. The chunk bitmap's
summary and the bitmap of non-empty counts are flops, because the allocator
and the victim choice read all of them at once. So are the table of copies
in flight and the frames that the read-back slots keep back (16 rows, the 12
slots padded to a power of two, of two frames of 74 bits: direction,
handle, sequence number, payload length and offset, FIN and rank). The
holder lists are counted apart from the holder entries.

======================== ============================== ==========
Store                    Shape                          Size
======================== ============================== ==========
holder table             16K x 1,146 bits               2.24 MB
frame records            256K x 131 bits                4.09 MB
next frames              256K x 18 bits                 0.56 MB
chunk links              256K x 18 bits                 0.56 MB
chunk bitmap             4,096 x 64 bits, 4,096 flops   32 KB
holder lists             4,096 x 14 bits, 16K x 29      66 KB
                         bits, 4,160 flops
copies in flight         256 x 19 bits, flops           608 B
read-back frames kept    16 x 2 x 74 bits, flops        296 B
total                                                   7.55 MB
======================== ============================== ==========

8 Scanning and verdict
======================

Each engine has two lanes, each scanning one task at one byte per cycle, so
one flow gets at most 3.4 Gb/s and the 40 lanes give 136 Gb/s. The automaton
has up to 4,096 states over 32 byte classes, with a full transition table of
two read ports per engine, so the next state is one RAM read. Hits are
lossless and written to the hit ring as blocks of up to 64 entries per task.
Each pattern's action class is folded into the flow's verdict in the cell at
the end of the task, and the frame's completion carries the verdict, so the
frame that completes a drop pattern is dropped itself.

9 Budgets
=========

The figures below size the design. The make target that measures each is
named where a test or run checks it; the others are derived from the
requirements.

=============================================== =============================== ==========================
Item                                            Figure                          Checked by
=============================================== =============================== ==========================
ingress                                         one beat per cycle; a 65 B      hd_parse unit test
                                                frame in two beats at 147 Mpps
                                                uses 69% of cycles
lookup                                          one per two cycles (212.5 M/s), hd_cmgr unit test
                                                70% busy at 148.8 Mpps
HBM reads at 64 B frames, every packet a miss   128 B x 1.09 per packet,        use case 1 test
                                                20.8 GB/s of 27.2
HBM writes, same traffic                        one 64 B line per packet,       use case 1 test
                                                9.5 GB/s of 27.2
outstanding context reads                       about 48 at 275 ns mean,        use case 1 test
                                                within 64 tags freed at data
                                                arrival
slot-changing writes                            half-open writes and move-free  flow table unit test
                                                inserts one per two cycles;
                                                120 Mpps of SYNs take 56%
retained store writes                           one masked beat per 64 B frame  derived
                                                with payload, no read
HBM reads at 64 B frames with TCP payload       context reads only, 324M beats  use case 1 test
                                                of 425M per second
cells in use at 64 B frames                     about 105 of 320                derived
scan                                            40 lanes x 3.4 Gb/s = 136 Gb/s  derived
frame store at 9,000 B frames                   about 1,120 pages resident      use case 1 test (PAGES)
host ring                                       6.8 GB/s, about 1.7G hits/s     derived
half-open table                                 120 Mpps of SYNs plus lookups,  derived
                                                63% of one port
timer port writes, a new flow in every 64 B     one whole block per seven       age_notice_rate unit test
packet                                          entries, 0.137 line writes per
                                                new flow
wheel tail blocks                               4,096 x 384 bits, 192 KB in     derived
                                                register file macros, of the
                                                256 KB planned
clock                                           425 MHz at the ASAP7 slow       make synth
                                                corner, about two 32-bit adds
                                                per stage
segment store on-chip state                     1,024 bits per holder entry and derived
                                                128 bits per chunk, 6 MB; as
                                                built 1,146 and 168 bits,
                                                7.55 MB (section 7.2)
=============================================== =============================== ==========================

The requirements size the frame store at 128 KB. A 9,000 B frame takes 21 us
to scan at one byte per cycle, so line rate keeps about 1,120 pages resident,
and the store is 512 KB (DR-14 in the design review).

10 Listed weaknesses
====================

A first copy that the receiver discards (an expired TTL one hop on, a PAWS
timestamp reject) and a changed retransmission of the same range would reach
the receiver with the second copy unscanned. The minimum TTL policy removes
the TTL case, and the retained-copy comparison of section 7.1, built in
``hd_ret``, drops a changed copy of bytes at or above the acknowledgement
point with a conflict alert (``top_retransmit``). Bytes below the
acknowledgement point are not retained, so a segment that starts below it is
forwarded without its payload. The weakness left is a retained copy that
can't be read, whose compared range is forwarded unchecked with a gap alert.
