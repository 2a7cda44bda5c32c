.. =============================================================================
.. implementation.rst: layout of the units that are split or reduced
.. =============================================================================

==============================
Hiddenite-DPI Implementation
==============================

1 Layout of the units
=====================

``make pnr`` lays out every unit of the block, whole where the flow takes it
and otherwise module by module or at reduced table sizes, as the unit's file
in ``syn/pnr/units`` sets. The README, section 5.1, lists how each unit is
taken and the figures of every layout. The sections below give, for the
units whose layout is reduced or split, what each layout holds of the
full-size unit and which paths of the block only synthesis times.

2 Context manager and memory master
===================================

``hd_mem`` is laid out whole at full size, with its 223,075 cells and 52
register-file macros of synthesis. Its die is set for 30% utilization, with
halos of 6 um around the macros and a placement density of 0.50
(``syn/pnr/config.mk``). The shell ``dv/pnr/hd_mem.sv`` gives the routed
netlist the RTL's interface ports. The netlist runs are the eleven ``mem_*``
tests of the whole unit, every one but ``mem_pick``, which tests
``hd_mem_pick`` alone. They leave out three checks that read the unit's
own signals: the bound on read grants to the segment and timer clients
while the others wait, the count of failed writes met by a merge in their
response cycle, and the held entry count of the write queue.

``hd_cmgr`` synthesizes to 567,200 cells at full size, about three quarters
of them in the 320 keys of 328 bits and their compare. A layout of that size
was not tried. By the flow times below (380 s for 85,347 cells, 1,897 s for
the 223,075 of ``hd_mem``) it would take an hour or more on three cores, so
the unit is laid out whole at 20 engines of two cells (``ENGINE_COUNT=20
CELL_COUNT=2``), 40 cells in place of 320. The netlist runs are the eleven
``cmgr_small_*`` tests, which run the unit's test programs at that size, and
the shell ``dv/pnr/hd_cmgr.sv`` stops a build at any other size. They leave
out the check of each cell's queued pages against the model and the count of
page limit drops of a lookup that pinned a draining cell, both of which read
the unit's own signals.

The reduced unit holds every structure that sets the clock at full size,
at the widths and depths listed below. What it does not hold is the length
and buffering of the fan-outs to all cells and of the reductions over all
cells, so the margin of those paths at full size rests on the estimate of
synthesis alone (known issues).

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Path
     - Full size
     - Laid out
   * - placement: loads compared pairwise, then the best engine's lowest
       free cell
     - 20 engines, loads of 9 bits, 16 cells an engine
     - 20 engines, loads of 6 bits, 2 cells an engine
   * - key compare in four slices, then their AND
     - 320 keys of 328 bits
     - 40 keys of 328 bits
   * - commit into the cells (state, count, generation, ring pointers and
       queued pages with their 11-bit sum)
     - fan-out to 320 cells
     - fan-out to 40 cells
   * - resolve: index, count and queued pages of the matched cell, then the
       cap and page limit compares
     - reductions over 320 cells
     - reductions over 40 cells
   * - write-back pick
     - priority over 320 cells
     - priority over 40 cells

Synthesis gives the figures below for both sizes. The slack before repair
is taken with ideal clocks and wires estimated from fan-out, and the
estimate is synthesis's own estimate of the slack after layout. At both
sizes the worst paths, before repair and in the estimate, end in the queued
pages of a cell, as the worst routed path of the reduced layout does. The
full size loses 100.5 ps of margin before repair and 42 ps in the estimate
against the reduced one.

.. list-table::
   :header-rows: 1
   :widths: 22 14 20 20 24

   * - Size
     - Cells
     - Slack before repair (ps)
     - Estimated slack (ps)
     - Measured by
   * - 20 engines of 16 cells
     - 567,200
     - 235.0
     - 41
     - ``make synth TOP=hd_cmgr``
   * - 20 engines of 2 cells
     - 85,347
     - 335.5
     - 83
     - ``make pnr TOP=hd_cmgr``

The layouts gave the figures below, with the layout on three cores. Cells
leave out tap, fill and decap cells and include the buffers that the layout
added. Slack is the worst slack in picoseconds, and no endpoint had negative
slack in a row that gives a figure.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 10 10 10 10 20

   * - Unit
     - Parameters
     - Cells
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Measured by
   * - ``hd_cmgr``
     - ``ENGINE_COUNT=20 CELL_COUNT=2``
     - 130,073
     - 698.1
     - 44.2
     - 1,150.7
     - 6.6
     - ``make pnr TOP=hd_cmgr``
   * - ``hd_mem``
     - full size
     - none
     - none
     - none
     - none
     - none
     - ``make pnr TOP=hd_mem``

``hd_cmgr`` passed every check. Every net was routed with no router
violation, the routed netlist was proved equal to the RTL in 29 s, and the
eleven ``cmgr_small_*`` tests passed on it in 1 to 32 s each. The flow took
380 s. Its worst setup path at the slow corner runs from the registered
release index into the queued pages of a cell.

``hd_mem`` has no routed result at its present settings, whose layout had not
finished when this was written (known issues). Its layout at the common
settings (45% utilization, halos of 2 um) met setup (186.3 ps) and hold
(10.0 ps) in the repair after global routing, with about 78,000 hold buffers
behind the input ports, but the router was left with 5,567 violations,
mostly spacing on M4 beside the register files and the supply straps, and the
flow stopped in its final report when the extraction of the routed design
failed. That routed netlist was still proved equal to the RTL in 219 s, and
the eleven ``mem_*`` tests passed on it in 3 to 121 s each. The flow ran
1,897 s up to its stop.

The block's synthesized netlist runs a top-level test in ``make pnr-block``,
which plain ``make pnr`` does not call, because the run does not fit a
memory slot of the shared machine. It runs ``top_reset_access``, a short
top-level test that passes a frame, on the top's own netlist and the units'
netlists of ``make synth`` (not laid out), four-state from x in every
register, with the RAM macros' models of the RTL runs and without the
checkers. A check bound into ``hd_top`` (``dv/pnr/hd_top_xcheck.sv``)
counts the clock edges out of reset at which a valid, ready or interrupt
output of the block is unknown. The target passes only when the test passes
and that count is zero.

On the netlists of the ``make synth`` run above the test passed, and every
valid, ready and interrupt output was known at each of the 4,058 clock
edges out of reset, after each of the test's 16 resets, from the first
cycle after the reset. That run took 1,300 s of wall time; it was started by
mistake outside a memory slot (``make -n`` ran it, see the tools'
README), so its memory was not measured. The same run in a memory slot held
11.2 GB after 7.5 minutes and 12.2 GB after 8.6 minutes, 549 s of processor
time, when the kernel stopped it for want of memory, before the test had
printed its first line. It needs more than the 10 GB that a check of
``make pnr`` may take on this machine, so it is not one (known issues).

Of these, only the memory port has a routed layout. Its figures are given
in the table below, in the columns of the table above, from ``make pnr
TOP=hd_ret_mem`` on commit ``b2d8040`` with the layout on two cores. No
endpoint had negative slack.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 12 10 12 10 4 6

   * - Unit
     - Cells
     - Area (um2)
     - Utilization
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Violations
     - Time (s)
   * - ``hd_ret_mem``
     - 3,611
     - 292.0
     - 2.2%
     - 898.0 (0)
     - 27.7
     - 1,117.0 (0)
     - 11.9
     - 0
     - 88

``hd_ret_mem`` passed every check but one netlist run. Its routed netlist
was proved equal to the RTL in 3 s, and 16 of the 17 ret tests passed on it
in 1 to 20 s each. ``ret_refill`` failed there because the testbench then
left out its count of appends that waited for a pool, which reads
``hd_ret``, still RTL in that run. Each shell now turns off only the probes
into its own module, and ``ret_refill`` passed on the same routed netlist
when run by hand. ``make pnr TOP=hd_ret_mem`` was not run again after that
change.

``hd_ret`` and ``hd_engine`` miss timing. On ``make pnr TOP=hd_ret`` the
clock tree of the 503 um die reached its 62,641 sinks after 479 to 841 ps,
with 361 ps of skew, while the block's constraints take every port against
the clock at its source with a minimum input delay of 30 ps. After the
tree, 55,148 endpoints missed hold, the worst by 817 ps, and the worst of
them were registers behind input ports (``age.rel``, ``retain_base`` and the
read data of ``mem``). The hold repair after the tree added 195,677 buffers
(14% of area) and still missed by 628 ps. Setup then missed by 501 ps, on
paths from registers with a late clock to the ``mem.req`` outputs, where
the tree's own repair had left 466 ps and a TNS of 301 ns. Global routing then still overflowed by 89,124 tracks
on 56,349 edges after 25 passes, and the run was stopped there, so
``hd_ret`` has no routed figures, proof or netlist run.

The first layout of ``hd_engine`` (commit ``e4bcafa``) was stopped after
placement. The automaton load came straight from the
``load_in`` port to the write pins of all 512 transition macros, nets of
2,176 pins that the repair left unbuffered, and the worst path missed by
83 ns. The load is now staged in registers, with the transition table in
eight banks, each written through registers of its own. The same run put
each copy of the transition table across the whole width of the 634 um die,
and the scan loop, from the registered row select of one copy through its
read multiplexer and the next-state logic back to a macro's read address,
missed by 2,042 ps after placement, before any repair on the clock tree.
That loop reads one byte a cycle from a table of 256 macros a copy, so it
spans some 300 um each way however the macros are placed.

The second layout (``make pnr TOP=hd_engine`` on commit ``a079f57``) was
stopped after placement too. The load's stage for the small tables drives
707 pins and each bank's stage 256, and the repair after placement left 89
drivers over the slew limit and 97 over the capacitance limit, each of
them a wire buffer that drives a whole such net. The worst path, from the staged load
into an output-list macro, missed by 20,300 ps. The engine therefore has no
layout past placement, and the timing of its scan loop after repair is not
known. Neither run reached the clock tree, the proof or a netlist run.

The third layout (``make pnr TOP=hd_engine`` on commit ``067dd40``) reached
global routing in 1,359 s on the die of 634 um and stopped there on
congestion, with an overflow of 240,683 tracks at the start of the reroute
after repair and 134,781 at its end. Setup stood at -27,471 ps after the
repair after placement (2,707 buffers), -26,355 ps after the clock tree and
-17,858.8 ps over 27,428 endpoints after the repair at global routing. The
worst path runs from the staged bank address of the automaton load through
one BUFx24 to a transition macro's write mask, with 27.9 ns of wire delay,
so the staged load still reaches macros across the die from one register.
Hold, worst from the ``time_ns`` input into ``now``, stood at -708.8 ps
after 45,372 and 54,514 hold buffers in the two repairs, each stopped at
the flow's buffer limit.

3 Segment store
===============

``hd_seg`` is laid out module by module from ``syn/pnr/units/hd_seg.mk``.
Synthesized whole with 256 holders and 4,096 chunks, by the synthesis step
of ``make pnr`` with the unit as its only module, it still gave 311,242
cells, because its pipelines, queues and read-back slots do not shrink with
the tables. Every module keeps the logic and pipeline depth of
the block. The holder table and the chunk records take 87 Mbit at full size,
so the modules that hold them are taken at the sizes of the seg unit tests,
and a shell in ``dv/pnr`` stops a netlist run at any other size. The chunk
allocator is taken at its full size, with 64 groups of 64 bitmap words, and
is run by ``seg_chunks_full``. The other modules have no table size.

The modules are taken as listed below, with the cells of the layout's own
synthesis step and the unit tests that run on each routed netlist.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Module
     - Synthesis cells
     - Netlist tests
   * - ``hd_seg_hold``
     - 111,986
     - ``seg_random``, ``seg_evict12``, ``seg_order_random``
   * - ``hd_seg_readback``
     - 76,632
     - ``seg_random``, ``seg_compare12``, ``seg_pair_run``
   * - ``hd_seg_buckets``
     - 40,103
     - ``seg_evict12``, ``seg_victim``
   * - ``hd_seg_chunks``
     - 39,304 and 32 macros
     - ``seg_chunks_full``
   * - ``hd_seg_records``
     - 2,794 and 128 macros
     - ``seg_random``, ``seg_holes``
   * - ``hd_seg_copy``
     - 14,451
     - ``seg_random``, ``seg_copy_age``
   * - ``hd_seg_flight``
     - 20,979
     - ``seg_random``
   * - ``hd_seg_evict``
     - 8,358
     - ``seg_evict12``, ``seg_victim_read``
   * - ``hd_seg_ports``
     - 811
     - ``seg_random``, ``seg_slot_note``

``hd_seg_ports`` has 1,969 port bits and gets a die of 70 um, and
``hd_seg_hold`` puts its 11,619 pins on every track of a die at 35%
utilization. The modules with macros get more room around them
(``syn/pnr/config.mk``).

Two kinds of path are shorter in these layouts than in the block. The RAM
wrappers tile the full holder table and chunk records from 2,048 rows of
register file macros, whose read mux after the macros has eleven levels
against five here, and the holder pipeline keeps 16,384 written flags
against 256. Those paths are timed only in the synthesis of the whole unit
(section 5). The unit's own part in ``hd_seg`` (the copy job queue, the
event queue, the first-chunk queue and the region registers) is in no
layout.

A netlist run defines ``ROUTED_<module>``. The seg testbench then leaves out
the counts that it takes inside that module (frames and held pairs compared
by the read-back, walks and the compare peak of the holder pipeline), and a
mode that waits on such a signal fails at once. The allocator's formal
checker is not bound in a run of its netlist.

The figures of the layouts are given in the table below, each from ``make
pnr TOP=hd_seg`` with the layout on three cores. Cells leave out tap, fill
and decap cells and include the buffers that the layout added. Slack is the
worst slack in picoseconds, and no endpoint had negative slack. Each of
these modules also passed the routing checks, the proof and its netlist
tests.

.. list-table::
   :header-rows: 1
   :widths: 20 14 10 12 10 12 10 12

   * - Module
     - Parameters
     - Cells
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Measured by
   * - ``hd_seg_copy``
     - none
     - 28,221
     - 202.6
     - 52.8
     - 1,049.9
     - 9.0
     - ``make pnr TOP=hd_seg``
   * - ``hd_seg_flight``
     - none
     - 32,531
     - 919.0
     - 76.7
     - 1,388.1
     - 10.3
     - ``make pnr TOP=hd_seg``
   * - ``hd_seg_evict``
     - none
     - 13,613
     - 194.1
     - 70.0
     - 940.7
     - 10.2
     - ``make pnr TOP=hd_seg``
   * - ``hd_seg_ports``
     - none
     - 2,857
     - 937.8
     - 71.9
     - 1,151.3
     - 11.0
     - ``make pnr TOP=hd_seg``

The other modules have no passing layout yet (known issues). Their closest
runs are listed below, each from ``make pnr TOP=hd_seg`` with the settings
named.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Closest run
   * - ``hd_seg_hold``
     - On a die of 390 um, sized for its pins at every second track, global
       routing ended with setup at -38 ps on the intake registers after
       11,797 hold buffers. With a pin on every track at 35% utilization
       (277 um) it met setup (+15.6 ps) and hold after global routing, with
       44,211 hold buffers after the clock tree, and detailed routing still
       had 3,755 violations, most of them fixed spacing at the edges of its
       36 macros, when the run was stopped.
   * - ``hd_seg_readback``
     - On the die of 250 um with a macro halo of 5 um (commit ``067dd40``),
       setup was +2.8 ps and hold +9.9 ps after the clock tree and the hold
       hook, and +90.7 ps and +9.96 ps after global routing, with 82,953 hold
       buffers in all (the clock reached the registers about 547 ps after
       the port). Global routing was no longer congested (108% of the tracks
       at the worst place). Detailed routing left 436 violations, 417 on M4
       at the pin edges of the ring's 128 by 64 register files, with 105
       shorts, so extraction refused the layout and the final report did
       not run. The routed netlist was proved equal to the RTL and passed
       ``seg_random``, ``seg_compare12`` and ``seg_pair_run``.
   * - ``hd_seg_buckets``
     - Detailed routing left 827 violations at 45% utilization and 501 at
       25% with a macro halo of 5 um (metal and end-of-line spacing, 26
       shorts). The routed netlist of the first run was proved equal to the
       RTL and passed ``seg_evict12`` and ``seg_victim``.
   * - ``hd_seg_chunks``
     - Detailed routing left 4,387 violations at 45% utilization, most of
       them fixed spacing on M4 at the edges of the 32 register file
       macros, and 3,175 at 25% with a halo of 5 um when the run was
       stopped.
   * - ``hd_seg_records``
     - Detailed routing left 12,190 violations at 25% utilization with a
       halo of 5 um (metal and end-of-line spacing between its 128
       macros).

4 Flow table
============

``hd_ftab`` is laid out module by module, as ``syn/pnr/units/hd_ftab.mk``
sets. At full size it holds 8,353 RAM macros, and its write-back operations
alone come to 358,381 cells, so its tables are taken at reduced sizes
through parameters whose defaults are the block's sizes. The half-open table
and the retry queue are taken at 128 sets (8,192 in the block), the fewest
that keep the queue in a RAM, and the fingerprint store at 2^16 buckets
(2^22) through ``FP_BUCKET_BITS``. Their logic and pipelines are those of
the block, but their RAM arrays are 64 times shallower, with 16 macros in
place of 1,024 for each way of the half-open table and each read unit of
the fingerprint store. The decode of the macro enables, the fan-out of the
set and row addresses and the read multiplexer behind the macros are
therefore shorter than in the block, and those full-size paths are timed
only by synthesis (section 5). The write-back operations and a mover pass on only the half-open set
index, and are taken at the 64 sets of the unit tests. Every other module
has the unit's own parameters. The unit's own logic (the table size
registers, the choice among requesters at the fingerprint, half-open and
table ports, and the table clear) lies in no module and is not laid out.

The modules are taken as listed in the table below. ``hd_ftab_op`` holds the
sixteen movers (``hd_ftab_slow``) and the own-key reads (``hd_ftab_own``),
which are also laid out alone. A mover takes its index as a port, so one
netlist serves all sixteen. A module that the unit builds with parameters
runs in the netlist tests behind a shell in ``dv/pnr``, which stops a build
at other parameters. The ``ftab_*_reduced`` tests are copies of unit tests
at the reduced table sizes, with the same checks.

.. list-table::
   :header-rows: 1
   :widths: 18 24 11 11 12 24

   * - Module
     - Parameters
     - Synthesis cells
     - RAM macros
     - Die
     - Netlist tests
   * - ``hd_ftab_look``
     - ``LOCKS=96``
     - 88,209
     - 2
     - 230 um for its 6,517 pins
     - ``ftab_lookup``, ``ftab_collide``, ``ftab_passlocked``, ``ftab_burst``
   * - ``hd_ftab_dlv``
     - none
     - 75,200
     - 72
     - 45% utilization
     - ``ftab_lookup``, ``ftab_reread``, ``ftab_readfail``, ``ftab_stream``
   * - ``hd_ftab_fp``
     - ``ID_W=82``, ``FP_BUCKET_BITS=16``
     - 3,587
     - 64
     - 380 um, macro halo of 10 um
     - ``ftab_lookup_reduced``, ``ftab_insdel_reduced``,
       ``ftab_clear_reduced``
   * - ``hd_ftab_half``
     - ``SET_BITS=7``
     - 64,968
     - 64
     - 380 um, macro halo of 10 um
     - ``ftab_half_reduced``, ``ftab_park_reduced``,
       ``ftab_lookup_reduced``, ``ftab_clear_reduced``
   * - ``hd_ftab_park``
     - ``SET_BITS=7``
     - 1,920
     - 1
     - 60 um for its 1,701 pins
     - ``ftab_park_reduced``, ``ftab_retry_reduced``, ``ftab_clear_reduced``
   * - ``hd_ftab_op``
     - ``HALF_SET_BITS=6``
     - 358,381 at 13 set bits
     - 10
     - 45% utilization
     - ``ftab_insdel``, ``ftab_full``, ``ftab_passwrite``
   * - ``hd_ftab_slow``
     - ``HALF_SET_BITS=6``
     - 13,726
     - 0
     - 270 um for its 7,967 pins
     - ``ftab_full``, ``ftab_passwrite``, ``ftab_ownlocked``
   * - ``hd_ftab_own``
     - ``ENTRIES=8``
     - 43,378
     - 0
     - 190 um for its 5,595 pins
     - ``ftab_insdel``, ``ftab_ownfail``, ``ftab_ownlocked``
   * - ``hd_ftab_resid``
     - none
     - 34,645
     - 0
     - 45% utilization
     - ``ftab_insdel``, ``ftab_reuse``, ``ftab_ownlocked``
   * - ``hd_ftab_task``
     - ``SOURCES=2``
     - 9,141
     - 13
     - 80 um for its 2,118 pins
     - ``ftab_task``, ``ftab_clear``, ``ftab_passwrite``

The figures of the layouts are given in the table below. Cells leave out
tap, fill and decap cells, and include the buffers that the layout added.
Slack is the worst slack in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 16 10 11 10 11 10 32

   * - Module
     - Cells
     - Setup, slow
     - Hold, slow
     - Setup, fast
     - Hold, fast
     - Measured by
   * - ``hd_ftab_look``
     - 178,950
     - 93.1
     - 41.0
     - 781.0
     - 8.5
     - ``make pnr TOP=hd_ftab_look``
   * - ``hd_ftab_park``
     - 6,825
     - 793.3
     - 78.5
     - 1,303.2
     - 11.4
     - ``make pnr TOP=hd_ftab_park``
   * - ``hd_ftab_slow``
     - 51,706
     - 182.6
     - 76.6
     - 853.8
     - 11.3
     - ``make pnr TOP=hd_ftab_slow``
   * - ``hd_ftab_own``
     - 87,673
     - 79.2
     - 76.3
     - 1,079.8
     - 9.4
     - ``make pnr TOP=hd_ftab_own``
   * - ``hd_ftab_resid``
     - 53,201
     - 1,017.4
     - 75.4
     - 1,452.1
     - 9.7
     - ``make pnr TOP=hd_ftab_resid``
   * - ``hd_ftab_task``
     - 22,466
     - 58.2
     - 22.6
     - 866.9
     - 7.7
     - ``make pnr TOP=hd_ftab_task``

``hd_ftab_look``, ``hd_ftab_slow``, ``hd_ftab_own``, ``hd_ftab_resid``,
``hd_ftab_park`` and ``hd_ftab_task`` passed every check of
``make pnr TOP=hd_ftab``: every net routed, no router violation, no negative
slack at either corner, the routed netlist proved equal to the RTL, and each
netlist test passed from an unknown state. The layouts ran two at a time in
one memory slot of the shared machine, so their wall times are not given.
``hd_ftab_dlv`` was not laid out to the end. Its last run was stopped before
detailed routing, with 60.4 ps of setup slack at the slow corner by the
global route's estimate and 10.0 ps of hold slack after repair.

The fingerprint store and the half-open table have no layout (known
issues). Each holds 64 register files of 128 words by 64 bits, all of whose
data and mask pins are used, and the router could not reach them all. The
fingerprint store left 7,031 violations at a macro halo of 2 um on a die of
45% utilization, and 6,197 at the platform's halo of 10 um on a die of
380 um, in both runs most of them on M4 inside the outlines of the macros.
The netlist of the second run was proved equal to the RTL and passed its
three netlist tests, but with the violations left no parasitics were
extracted, so it has no slack figures. The macros placed by hand in rows,
unmirrored and with their pins on the M3 and M4 tracks, left 11,292
violations. The half-open table, with 64 macros of the same kind, was not
laid out to the end. ``hd_ftab_op`` is set up in the target but has not been
laid out.
