Shehnai-TM microarchitecture
============================

The block is built from the units below, all in one clock domain with one
synchronous active-low reset. Types, widths and the latencies seen between units
are fixed in the package ``sht_pkg``. Every RAM is instantiated through
``sht_ram_sp`` or ``sht_ram_1r1w``, which keep a plain array in simulation and
map arrays over 4,096 bits to the ASAP7 fakeram (single port, 256 x 256 or
2048 x 39) and fakeregfile (1R1W, 128 x 64) macros in synthesis, as given under
RAMs below. Both wrappers have a read latency of one cycle, and the 1R1W
wrapper returns the old word when one address is read and written in the same
cycle.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Unit
     - Module
     - Contents
   * - ingress
     - ``sht_ingress``
     - stream slave, sideband checks, one packet request at the first beat,
       a 16-beat RAM FIFO that covers the decision of every copy, cell-pair
       writes with the reference count, packet end at the last beat, early
       and late TLAST handling
   * - replication
     - ``sht_mcast``, ``sht_mcast_expand``
     - load and walk registers, group table read, one request per copy per
       cycle, decision pipeline, copy FIFO, expansion of each packet end into
       one enqueue per admitted copy, early TLAST corrections
   * - admission
     - ``sht_admit``
     - four-stage decision pipeline, per-queue charge and credit RAMs, pool,
       class and descriptor counters in flops, XOFF hysteresis, WRED datapath
   * - cell buffer
     - ``sht_cellbuf``, ``sht_cellfree``
     - 32 banks of data, link and count RAMs, per-bank free FIFOs, read input
       register, early six-candidate bank pick and late six-to-three select,
       reference counts with write-back bypass
   * - queue manager
     - ``sht_qm``
     - descriptor pool of 65,536 with its free ring, per-queue state tables for
       the H and T lists, enqueue and dequeue pipelines with same-queue bypass
   * - scheduler
     - ``sht_sched``, ``sht_sched_queue``, ``sht_shaper``
     - queue level with one candidate per class, class and port levels with
       strict priority and deficit round robin, pause gating, port credits,
       CIR and PIR token buckets for 48 classes and 6 ports, launch register
   * - dequeue
     - ``sht_deq``
     - descriptor reservation queue, per-port counts of open packets, two
       walking slots, five-entry skid store ending in the egress output
       register
   * - registers
     - ``sht_regs``
     - APB slave, flop shadow and active registers, banked per-queue and
       multicast tables with background refresh and one read port per client,
       status, interrupts and counters
   * - statistics
     - ``sht_stats``
     - per-queue packet, byte, drop and mark counter RAMs with update pipelines
       and read copies, watermark RAMs for decision and reservation occupancy,
       pool ``WATERMARK`` and ``COUNTER_WRAP`` causes
   * - spill engine
     - ``sht_spill``
     - segment owner, per-queue segment state, turns, block staging, write
       bursts, close, splice and abandon
   * - refill engine
     - ``sht_refill``
     - per-queue read state, landing reservations, 64 read tags, reorder in the
       cell buffer, in-order commit, header parse, appends to H
   * - DRAM block manager
     - ``sht_dram_blk``, ``sht_dram_blk_ring``
     - never-used counter, head and tail caches, free-list ring in DRAM and
       its read and write bursts
   * - DRAM arbiter
     - ``sht_dram_arb``
     - deficit round robin over queues with DRAM work, AXI4 master channel
       multiplexing and ID routing

The connections of the migration units are given under Migration below.

The payload of an event, launch, request or response between units is defined
only in a cycle in which its valid is high, and every consumer ignores it
otherwise.

Latencies between units
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Name
     - Cycles
     - Meaning
   * - ``ADM_LAT``
     - 4
     - admission request accepted to decision
   * - ``CB_LINK_LAT``
     - 2
     - cell-pair read accepted to its link
   * - ``CB_RD_LAT``
     - 3
     - cell-pair read accepted to data and tag
   * - ``QM_LAUNCH_LAT``
     - 4
     - scheduler launch to popped descriptor and release
   * - ``QM_EVT_LAT``
     - 2
     - launch to the queue's new head event
   * - ``RELAUNCH_GAP``
     - 3
     - launches of one queue are at least this far apart
   * - release visible
     - 2
     - a release reaches every decision accepted two cycles after it arrives
       at admission, so six cycles after the launch at most

Ingress
-------

The packet request leaves for replication in the cycle the first beat is
accepted, and ``o_in_tready`` depends on the request's ready at a first beat
only, so that a first beat is never taken without its request and the body
beats of a packet keep flowing while its copies are decided. Packets with a
length or port error make no request. Beats wait in the FIFO with their write
attributes (cell count, last-cell bytes, error and unused cells) computed at
acceptance. The write side takes the answer of a packet at its first beat,
writes the beats of an admitted packet as cell pairs with a reference count
equal to its admitted copies, and discards the others. The packet end is pushed
one cycle after the last write, when the cell buffer has returned the packet's
first pair, and waits in a four-entry FIFO for replication.

The beat FIFO holds 16 beats in a 1R1W RAM behind a two-beat output buffer in
flops. A beat goes straight into the buffer when the buffer has room and no
older beat waits in the RAM, so the head is seen in the cycle after acceptance.
Otherwise it is written to the RAM, which is read as soon as the buffer has room
for the returning beat, and the buffer then delivers one beat per cycle.

Multicast
---------

Replication sits between ingress and admission on the request side and between
ingress and the queue manager on the enqueue side. Every admission request
leaves from the walk register, which holds one packet and requests its copies
one per cycle. A load register in front of it holds the next packet, so the
group-table read and the pick of the first entry of a multicast packet are done
while the packet ahead is still being decided, and a packet of c copies takes c
decision slots. Admitted copies wait in a copy FIFO until ingress reports the
packet written.

.. list-table:: Replication ports
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Function
   * - ``i_pkt_req_valid``, ``i_pkt_req``, ``o_pkt_req_ready``
     - in
     - one request per packet (``pkt_req_t``) at its first beat
   * - ``o_pkt_dec_valid``, ``o_pkt_dec``
     - out
     - one answer per request (``pkt_dec_t``), in request order, with no ready
   * - ``i_end_valid``, ``i_end``, ``o_end_ready``
     - in
     - one packet end (``pkt_end_t``) per admitted packet, in order
   * - ``o_mcast_rd_valid``, ``o_mcast_rd_group``
     - out
     - read of the active group table in the cycle the first beat is accepted
   * - ``i_mcast_copy_valid``, ``i_mcast_copy_qid``
     - in
     - the seven entries of the group, one cycle after the read
   * - ``o_adm_req_valid``, ``o_adm_req``, ``i_adm_req_ready``
     - out
     - one request per copy (``adm_req_t``) with ``first_copy`` and
       ``last_copy``, from registers
   * - ``o_adm_req_qid_copy``
     - out
     - copies of the request's queue, one for each group of admission's first
       stage loads (``ADM_QID_COPIES``)
   * - ``i_adm_dec_valid``, ``i_adm_dec``
     - in
     - decision ``ADM_LAT`` cycles after its request is taken
   * - ``o_rel_valid``, ``o_rel``, ``i_rel_ready``
     - out
     - early TLAST correction of one copy, on admission's misc release input
   * - ``o_cnt_set_valid``, ``o_cnt_set_cell``, ``o_cnt_set_copies``,
       ``i_cnt_set_ready``
     - out
     - copies of a packet with two or more, keyed by its first cell, for the
       copies-left table
   * - ``o_enq_valid``, ``o_enq``, ``i_enq_ready``
     - out
     - one enqueue (``qm_enq_t``) per admitted copy, from a register
   * - ``o_mcast_discard``
     - out
     - one-cycle pulse in the slot of a group with no ``VALID`` entry

A request is taken when the load register is empty or passes its packet to the
walk register in the same cycle, and when the copy FIFO can hold
``MAX_COPIES`` copies beyond those claimed. A packet claims its copies at the
accept, seven for a multicast packet until its entries arrive and then one per
entry. The claim ends when a copy is dropped or leaves the FIFO, so the claims
cover the FIFO, the shift register and the two registers, and no decision ever
waits for room.

A unicast packet goes straight to the walk register when the load register is
empty and the walk register is free by the end of the cycle, and to the load
register otherwise. A multicast packet always goes to the load register. In
the cycle after its accept its entries arrive from the table, and they are
passed to the walk register if it is free and registered in the load register
if not. The walk register takes the packet with its entries, the queue of the
lowest ``VALID`` entry in its queue copies and the mask of the others. Each
request taken moves to the next entry of the mask, and the walk register is
free in the cycle its last request is taken. A group with no ``VALID`` entry
stays one slot in the walk register without a request.

.. list-table:: Back-to-back multicast packets of c copies, the second accepted in cycle t
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Work
   * - t
     - read the group table, register the packet in the load register; the
       packet ahead takes its first slot in t + 1 at the latest
   * - t+1
     - entries arrive, held in the load register while the walk register is
       busy
   * - e
     - last copy of the packet ahead; the load register passes the packet to
       the walk register
   * - e+1 to e+c
     - one request per copy while admission is ready
   * - last copy + ``ADM_LAT``
     - answer to ingress with the number of admitted copies

Each request taken by admission, and each slot of a group with no member,
enters a shift register of ``ADM_LAT`` stages that carries the copy's queue and
whether it is the packet's last. The stage at its end meets the decision, adds
an admitted copy to the packet's count and pushes the copy's queue, spill flag,
pool, charge, lossless bit and mark into the copy FIFO, which holds 64 entries
in flops (``sht_mcast_expand``). The packet's answer is made from the count
when its last stage arrives, so answers leave in request order.

Expansion takes the packet end at the head of ingress's FIFO and the copy at
the head of the copy FIFO, and loads one enqueue per cycle into the enqueue
register in entry order. The register keeps the copy FIFO's read mux and the
packet-end handshake off the queue manager's table addresses. The descriptor
takes the head pair, bytes, cells, class and error flag from the packet end and
the pool, charge, lossless bit and mark from the copy. A packet of two or more
copies is marked ``mcast`` with ``class_last`` clear, and a packet of one copy
is queued as a unicast packet. The packet end is popped with the last copy.

.. list-table:: Figures with every ready high
   :header-rows: 1
   :widths: 55 45

   * - Path
     - Cycles
   * - unicast first beat to decision, with no decision ahead
     - ``UCAST_DEC_OFFSET`` (1)
   * - multicast first beat to first copy decision, with no decision ahead
     - ``MCAST_DEC_OFFSET`` (2)
   * - one-beat packet of seven copies, first beat to answer
     - 12
   * - one-beat packet of seven copies, first beat to first enqueue
     - 16, and one enqueue per cycle after it
   * - one-beat unicast packet, first beat to enqueue
     - 9

Before the first copy of a packet with two or more copies is sent, the packet's
first cell and its copy count are offered to the copies-left table, and the
first enqueue waits until that set is accepted. It may leave in the same cycle.
The table (``sht_mcast_count``) accepts a set in every cycle after reset, so the
enqueues are never held by it.

The table counts a copy down when its launch or spill pop is released with
``mcast`` and ``class_release`` set, and the last copy of a packet gives the
packet's class release. A set and a count-down can arrive in the same cycle, and
one RAM write port cannot take both, so the state is split into two tables that
each have a writer of their own.

.. list-table:: Copies-left tables
   :header-rows: 1
   :widths: 20 20 30 30

   * - RAM
     - Entries
     - Write
     - Read
   * - ``u_copies``
     - 65,536 x 3 bits
     - the copies of a packet, at its set, keyed by its first cell
     - at a count-down
   * - ``u_launched``
     - 1,024 words of 64 cells x 3 bits
     - the count-down's word, or a zero word of the clear
     - at a count-down

An entry of ``u_launched`` holds the copies of the cell's packet counted down so
far, and it is 0 for a cell that heads no live multicast packet. The last copy
writes 0 back, so a set never writes ``u_launched`` and the next packet on that
cell starts from 0. This relies on every admitted copy counting down exactly
once. A refilled copy was counted at its spill pop and is not counted again.

.. list-table:: Count-down of a copy released in cycle t
   :header-rows: 1
   :widths: 12 10 78

   * - Stage
     - Cycle
     - Work
   * - S0
     - t
     - read ``u_copies`` at the first cell and ``u_launched`` at its word;
       compare the word and the cell with the write-backs of this cycle and
       the cycle before
   * - S1
     - t+1
     - counted = entry + 1; the last copy when counted equals the copies; write
       the word back with the entry set to counted, or to 0 for the last copy
   * - out
     - t+2
     - ``o_cls_valid`` and ``o_cls`` for the last copy

The class release of the last copy thus reaches admission ``QM_LAUNCH_LAT`` + 2
cycles after the launch and is seen by decisions two cycles later, 8 cycles
after the launch, which is ``REL_LAT_MAX``.

The write of ``u_launched`` is registered in the wrapper (``WRITE_AHEAD``), so
no gate of the count stands before a macro pin, and a read misses the
write-backs of its own cycle and of the cycle before. Each of them changed one
entry of one word, so S1 lays both written entries over the word read when the
words match, the newer last. This serves later copies of the same packet and
the copies of other cells of the same word, whose write-backs must keep their
neighbours' counts. The copies need no bypass. A set is written in its accept
cycle and is read from the next, and no copy of a packet is launched before its
set is accepted, so a count-down read in the cycle of a set belongs to the
cell's previous packet and finds that packet's copies.

``u_launched`` is written in whole words, so the clear writes one word per cycle
and fills the table with zeros in the 1,024 cycles after reset, the length of
the per-queue clears. No copy is launched before admission's initialization is
done, which is later. ``u_copies`` is not cleared, because an entry is read only
after its set.

A packet end with unused cells (early TLAST) sends one correction per copy on
admission's misc release input, one per cycle in entry order, with the copy's
queue, pool, charge and lossless bit, the packet's class and unused cells, and
``class_release`` set for the first copy only. The corrections read the copy
FIFO at an offset from its head, and the first copy is not enqueued before the
last correction is accepted, which may happen in the same cycle. Every
correction of a packet is therefore made before any of its copies is queued.

A group with no ``VALID`` entry makes no admission request and does not advance
the LFSR. It takes a slot in the walk register like a copy, pulses
``o_mcast_discard`` in that slot, rides the shift register and is answered
with ``admit`` clear ``ADM_LAT`` cycles later.

Reset clears the load and walk registers, the claims, the shift register, the
copy FIFO, the expansion state, the enqueue register and the count-down stages,
and starts the clear of ``u_launched``. Admission and ingress are reset with it, so no decision or
packet end of a packet from before the reset arrives afterwards.

Admission
---------

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Stage
     - Cycle
     - Work
   * - S0
     - A
     - read the charge RAM and the copy of the credit RAM, request the queue
       configuration, register the flop configuration of the request's class
       and the WRED profiles, sample and advance the LFSR
   * - S1
     - A+1
     - occupancy as charge minus credit, bypassing decisions A-3 and A-4,
       thresholds for every outcome of the two decisions ahead, WRED difference
   * - S2
     - A+2
     - decision A-2 is known, compares selected by it, WRED product
   * - S3
     - A+3
     - decision A-1 is known, rules 1 to 7, class charge at the first copy
   * - out
     - A+4
     - ``o_dec``, charge RAM write, flop counter charges

The request comes from replication's registers with ``ADM_QID_COPIES`` (4)
copies of its queue. They address the charge RAM, the copy of the credit RAM,
the queue configuration read and the stage registers, one each, so no net of
the queue number drives every load of S0. A ``QSTAT`` read takes the slot with
its own queue through a two-way select in front of each group, and each select
is kept apart in synthesis.

Every field of a decision comes from the configuration that is active in cycle
A. The queue configuration is read from the active bank in A, and the flop
fields are registered in A with it: the lossless bit, the pool and its
``POOL_SIZE`` and the thresholds of the request's class, selected by the class
in the request, and ``DESC_RESERVE``, ``SPILL_EN``, ``DYN_THRESH`` and
``ECN_MODE``. All four WRED profiles are registered, because the profile number
arrives with the queue configuration in A+1. A commit that completes in A
changes both halves from the decision of A+1 on. No later stage of the
decision reads the active configuration. The XOFF state is not part of a
decision and follows the class thresholds and modes of each cycle.

A release reads the credit RAM in its first cycle and writes both credit RAMs
and the flop counters in the next, which gives the release visibility above.
The credit word also holds DQ_q, so launch releases, the spill engine's read
releases, refill events and early TLAST corrections share its
read-modify-write, one per cycle and in that order. Only the launch release
has no ready, and the others wait behind it.

A spill pop arrives as a launch release with ``spill`` set. It adds its cells
to DQ_q and DK_k, frees the descriptor and releases the class of a last copy,
but it leaves O_q, M_q and the pool alone. The spill engine sends the cells it
has read from the cell buffer as one read release per block (``spill_rel_t``),
with the queue, the cells for O_q, the cells for M_q and the cells for each
pool. It takes the credit slot like a launch release, with its own amount for
M_q, and the pool flops subtract the four pool amounts in parallel. At most one
such event comes per block, so the spill engine adds about one slot in 31 cells
of spill traffic.
Copies of the charge and credit RAMs serve the spill engine's occupancy reads.

Cell buffer
-----------

A dequeue read accepted in cycle A is held in an input register and executes
in A+1, when it reads the data, link and count RAMs of its banks. The link of
the pair leaves the link RAM in A+2 and goes out through the bank select
without a register (``CB_LINK_LAT``), so the dequeue can send it on as its next
read in A+2. The count is decremented through the write-back bypass in A+2,
and data and tag return from a register in A+3 (``CB_RD_LAT``), when the count
is written back or the row returns to its bank's free FIFO. A pair held in one
bank reads its first cell in A+1 and its second in A+2, and ``o_dqr_ready`` is
low in A+1. The second cell of such a pair leaves its RAM in A+3 and joins the
returned data there. Because the read is held in a register, no path runs from
the read port to the bank select, the RAMs or a ready output.

Write banks are chosen around the reads. An ingress pair accepted in cycle Y
was given six candidate banks in Y-1 (banks with a free row, no count
write-back due in Y and no queued spill read). In Y the select drops a
candidate whose free FIFO no longer shows a head row after the pops of Y-1,
and the banks of the registered read that executes in Y and of the second cell
of a one-bank read pair. The rest are the survivors. The first two survivors
take the ingress pair, and the refill cell takes the first later survivor that
is not in its mate's bank. The pair is returned in Y+1, and the link of the
previous pair of the packet is written then. A spill read issues only in a
cycle in which no read of that cycle uses its bank, so every read executes in
the cycle after it was accepted and none waits for a write.

Every ready output is formed from registers, so no path runs from an input of
the cell buffer to one of its outputs:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Ready
     - Formed from
   * - ``o_dqr_ready``
     - the registered read (low when it is a one-bank pair), the one-bank flag
       of the bank pick and the turn
   * - ``o_inw_ready``
     - the survivors, the live free FIFO heads, the pending second cell of a
       one-bank ingress pair and the turn, as in the table below
   * - ``o_rfw_ready``
     - the same, as in the table below
   * - ``o_spr_ready``
     - the last entry of the spill queue
   * - ``o_lnk_ready``
     - the held commit link, which is written unless the ingress link write
       of the last cycle uses its bank
   * - ``o_rff_ready``
     - the held refill free, which is carried out unless its bank has a
       registered read, a spill read or a returned row in that cycle

The write readies follow the number of survivors, which needs only registers:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Cycle
     - ``o_inw_ready``
     - ``o_rfw_ready``
   * - after a one-bank ingress pair
     - low
     - low
   * - four or more survivors
     - high
     - high
   * - two or three survivors
     - high in turn cycles
     - high in the other cycles
   * - one survivor, the only bank with free rows, with a second free row and
       no count write-back due in the next cycle
     - high in turn cycles
     - high in the other cycles
   * - one survivor, otherwise
     - high in turn cycles for a single-cell beat refused in the cycle
       before, else low
     - high, or in the other cycles where ``o_inw_ready`` can be high
   * - no survivor
     - low
     - low

``o_inw_ready`` means room for a pair, whatever ``i_inw_two`` says. A
single-cell beat refused in one cycle is still offered in the next (the
ingress holds its beat until it is taken), so a register that saw the refusal
tells the select that the waiting beat needs one cell, and with one survivor
the beat is taken in the next turn cycle. The turn is a register
that toggles every cycle. With four survivors the refill cell finds one outside
its mate's bank whatever the ingress takes, and with two or three the two
writers are ready in alternate cycles, so the refill cell again has two
survivors to choose from. With a single survivor the mate is not looked at, and
a refill cell whose mate is in that bank is written there, and its pair is read
in two cycles.

A pair goes to one bank only when a single bank has free rows, and its second
cell is written in the cycle after it is accepted. That cycle is kept free:
the ingress and refill writes wait, the spill read of that bank yields, and
the pair is taken only when the bank holds a second row and no count
write-back is due in that cycle. A dequeue read accepted in the pair's own
cycle would execute in that next cycle, and its banks are not known in time,
so ``o_dqr_ready`` is low in the turn cycles while a single bank has free rows.
The dequeue then reads at up to half rate, which happens only when the buffer
is within one bank's rows of full.

The ready outputs are low in every cycle of a reset after the first and in
the first cycle after it, through the register behind ``o_init_done``. In the
first cycle of a reset they still show their value from before, and a transfer
taken then is dropped, because the cell buffer and every unit on its ports
clear their state at the end of that cycle. An operation started in that cycle
changes only state that the reset clears or that is written again before it is
read, and ``o_inw_pair`` and ``o_rfw_cell`` keep their values.

Queue manager
-------------

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Side
     - Cycle
     - Work
   * - enqueue
     - E
     - take a descriptor from the allocation register, read the enqueue state
       and dequeue counts
   * - enqueue
     - E+1
     - merge the bypasses, decide empty or one-packet queue, new tail and count
   * - enqueue
     - E+2
     - write state, link of the old tail and the descriptor, ``o_evt_enq``
   * - dequeue
     - L
     - read the dequeue state, the enqueue count copy and the head slots
   * - dequeue
     - L+1
     - packets held, current and new head, and for a spill pop the check of
       the head against its room, stop and the active lossless modes
   * - dequeue
     - L+2
     - write the state, read the popped descriptor and the new head's link,
       free the popped descriptor, ``o_evt_deq``, the spill pop's answer
   * - dequeue
     - L+3
     - link data into the next slot
   * - dequeue
     - L+4
     - ``o_launch`` and ``o_rel``

The enqueue side bypasses its own last two writes and the dequeue writes of the
last two cycles, and the dequeue side bypasses the enqueue writes of the last
two cycles. With three cycles between launches of one queue, the dequeue state
written in L+2 is in the RAM before the next read.

Each queue keeps H and T in two list slots, and a role bit names the slot that
is H. A splice into an empty H flips the role bit. Otherwise T's head is linked
behind H's tail and T is emptied, and T's epoch bit is set opposite to the
dequeue side's copy so that the dequeue side drops the head it kept for the old
T. Setting rather than toggling the bit matters, because two splices with no
dequeue between them would otherwise make a stale head look current again. The
dequeue side also bypasses its own writes of the two previous cycles, because a
spill pop may be followed by a launch of its queue one or two cycles later, and
a launch by a pop.
It also bypasses the next slot written in the previous cycle, because a launch
three cycles after a launch of its queue reads that slot in the cycle in which
its link data is written. No dequeue of a list follows a dequeue of the same
list that reads a link by one or two cycles, because the link data reaches the
next slot only at L+3. The relaunch gap, the spill request gap and the event
latency keep this so.

The enqueue state and the dequeue-count copy are each built from slices of one
macro column (64 bits). Every slice has its own copy of the read and write
address selects and enables, kept apart in synthesis, so no queue number of the
enqueue side drives every macro of the two tables. Replication's enqueue
arrives from a register.

Scheduler
---------

The scheduler has three levels. The queue level (``sht_sched_queue``) keeps one
candidate per egress class, the class level (``sht_sched_class``) keeps a held
selection and a look-ahead per port, and the port level in ``sht_sched`` launches
at most one packet per cycle from a register. Token buckets are kept by
``sht_shaper`` in 8.16 fixed point.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - V0
     - choose the class to search (round robin over the 48 classes, one start
       per cycle), decode its queue range from its registered ``QBASE`` and
       ``QCOUNT``, build its strict and weighted queue sets, start three
       find-first-set searches
   * - V1
     - read the head-byte and deficit RAMs and, through the scheduler's read
       port of the active per-queue table, the quantum of the found queue
   * - V2
     - bypass queue events and decide the candidate

Queue deficits are held in a 1R1W RAM, except for one queue of each class, the
last one it selected, whose deficit and quantum are held in the class's slot of
flops. The RAM is cleared in the ``QUEUE_COUNT`` cycles after reset (1,024 at
full size), before the first visit. A deficit is written a cycle after the V2
stage that forms it, which keeps the write off the path through the RAM read and
the V2 compare. The class of an event's queue is found by comparing its number
with the 48 registered ranges, so a range takes effect with the commit like
every other field.

A commit can move a slot's queue into the range of another class, and the slot
then keeps its deficit until that class visits the queue. V2 therefore compares
its queue with the queue of every slot, and a hit in any slot gives the
deficit. A hit in another class's slot clears that slot in the same cycle, and
the deficit goes to the visiting class's slot or, when it does not cover the
head packet, to the RAM. Each queue has exactly one deficit, in one slot or in
the RAM. A slot can then be written back for a queue that another class reads in
the same or the next cycle, so V2 also takes the deficit from a RAM write that
lands in the cycle of its read or in its own cycle. The compares, the held value
and the select come from flops and reach the V2 compare ahead of the RAM read and
its owed-quantum add, which still meet one 2:1 select.

When a visit leaves its queue in the class's slot, the slot's former queue goes
back to the RAM, with a quantum added when the search passed over it. Whether
it was passed over is found in V1, from the slot's queue, the visit's queue and
pointer and its queue set, because only the class's own visit moves that slot's
queue. V2 adds only the slot's valid flag, which another class's visit can
clear in between, and picks the deficit or the deficit plus the quantum, both
formed beside it.

``sht_sched_mode`` keeps per queue the ``STRICT`` bit and whether the quantum
covers every packet, in a shadow and an active bitmap. The register table
reports every write into its shadow bank, and the shadow bitmaps take the same
write. The commit loads the active bitmaps from the shadow ones at the end of
the scheduler's commit cycle, in which a visit that starts is dropped. The table
then refreshes its new shadow bank from the new active one, which is the former
shadow bank, and the shadow bitmaps already hold it, so they need no refresh.

The commit clears the known flag of every queue, so every queue takes the slow
path at its next visit. A slow visit reads the one queue it visits, wherever its
deficit is held, so the one-step search never passes over a queue held in
another class's slot and never sets the owed flag of a held queue. Each slot
also has a current flag, which the commit clears and a visit sets when it
leaves its queue in the slot and rewrites the slot's quantum from the active
table. Only a current slot lets a dequeue event set its queue's flags or catch
its next packet, because a slot that is not current may hold a queue outside
its class's range or the quantum of the former configuration. After a commit no
visit starts until every queue launched before it has had its dequeue event,
which takes at most ``QM_EVT_LAT`` + 2 cycles, so no selection passes over a
queue whose next packet is not yet known. Every launch has exactly one dequeue
event, so a count of launches in flight tells when they have all come back, in
place of an OR of the 1,024 busy flags beside the visit's own reads of them. No
launch starts in the hold, so the count only falls. The hold and the deficit
clear after reset let V0 search as usual and drop only the visit it would
start, as a commit does, so they stay off the search. A class whose candidate
was launched waits for that queue's dequeue event, which can make the next
selection directly, so a lone queue is
launched every three cycles. When every backlogged weighted queue's quantum is 0
or at least 9,216 bytes, one search step settles the whole deficit loop of the
specification. With smaller quanta each loop pass is one step of about three
cycles, and a class waits up to 47 cycles for its turn. The class level runs the
loop in one cycle when a child covers within one quantum, and otherwise adds one
quantum per cycle. The port deficit is charged when the port is selected, and the
class and queue deficits and the buckets when the launch leaves the register. The
launch register leaves in the cycle after the grant, with one copy of the queue
number for each group of read ports of the queue manager, so no net of the launch
drives more than a few tens of RAM pins.

The port level counts the beats launched and not yet sent on the egress stream.
The count takes the launch leaving the register and a registered pulse from the
dequeue for every beat sent, so it is never below the beats still to be sent. A
port is eligible only while the count is below ``EG_WINDOW_BEATS``. The room and
the beats a passing packet may have are registered for the next cycle, formed
beside the search for every port's packet and picked by the launch, so the
search starts from flops. A held selection needs no relaunch-gap compare, because its
queue is selected only after its dequeue event, ``QM_EVT_LAT`` cycles after its
launch, and it is held for a cycle before it can go. Only the caught packet is
compared with the launches of the two previous cycles. A port that launched in the previous cycle or waits for its
queue's relaunch gap is waited for when the deficit loop reaches it and no other
port covers, and a port that waits for its next selection is waited for up to 8
cycles, counted per port. Without the wait, a throttled stream that opens the
window in such a cycle would give the round to the other ports and skew the
shares.

A packet caught from the queue manager's dequeue event is not searched at the
port level. It is launched in the event's cycle when the search launches
nothing and changes no deficit, no strict port above it is pending, its port is
otherwise eligible, and its port is strict or has a deficit that covers the
packet. The search idles with other ports eligible when the round has reached a
blocked port, most often the caught port itself waiting for this event, and no
eligible port covers its packet. The catch then takes the blocked port's place
as any covering port would, and the pointer moves to the caught port only when
no weighted port that is eligible or blocked lies ahead of it in the round. The
deficit takes the packet's bytes from a subtract formed beside the catch.
Otherwise the caught packet becomes the held selection and the next search
takes it. Were the catch refused whenever another port held an eligible
selection, a lone queue would relaunch only every four cycles beside busy
ports, which is 143.75 Mpps against the 148.8 Mpps of 64-byte packets at
100 Gb/s. The path from the event to the port deficits is the compares of the
event's queue and bytes, the catch decision and one select, and the search's
launch and change flags add one gate to that select.

The class and port modes that the selection, the catch and the search read
(``SHAPER_EN``, ``STRICT`` and the quantum) are registered copies of the active
configuration, one cycle behind it. The active configuration changes only in
the cycle of the commit pulse, in which no class is selected, caught or
dropped and no port is searched or launched, so the copies are current in
every cycle in which they count. The reach of each class takes the
configuration directly. A shaper charges a launch when its ``SHAPER_EN`` was
set in the launch's grant cycle, which is registered beside the launch, so a
commit in the launch cycle does not change the charge of a packet selected
before it. The port search also runs as if the
dequeue had room and no commit were under way, and these two inputs only gate
its launch, change and deficit write, because without them no port is ready
and the search does nothing. Both keep the configuration and these late inputs
off the path from the held selection to the launch register. Each class deficit
is formed with the launch's charge already taken off, and so is every deficit
that the class search can write (the deficit, and the deficit plus one or two
quanta), beside the search's compares, so the search and the catch only steer
the final select. The charged class comes one-hot from a register loaded at the
grant, so only the packet's byte count fans out to the 48 deficits.

Registered credits, fits and charges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler is laid out at its full size of 1,024 queues. Three kinds of
register keep the port level and the shapers within one cycle there. They are
listed below with the cycle of the launch, in which ``o_launch_valid`` is high,
and the grant, which is the cycle before it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Register
     - Contents
     - Timing
   * - ``credit_return_r``
     - ``i_credit_return``, one bit per port
     - A return in cycle t is added to the counter in t + 1, reaches
       ``credit_r`` in t + 2 and counts for a grant in t + 2, that is for a
       launch in t + 3 (``CREDIT_LAT``). It was t + 2 with the input taken
       straight into the counter.
   * - ``fit_r``, one per port
     - the held packet's beats are at most the port's credits, and the credits
       are not negative
     - Formed in cycle t from the next value of the held selection and the next
       value of ``credit_r``, and used in t + 1 by the port's eligibility and
       by its strict pending state. It is exact, so no figure changes.
   * - charge registers, one set per shaper
     - the rate's integer part and the burst, each less the bytes of a launch
       through the shaper's class or port
     - A launch in cycle t is taken into the shaper's own registers in t,
       subtracted from both buckets in t + 1, and shown by the buckets from
       t + 2, one cycle later than before.
   * - ``spent_r``, one per port
     - the port launched two cycles ago
     - A port with its shaper enabled is not granted in the cycle after
       ``spent_r`` would have let it, so its grant sees its last charge.

The fit replaces the 25-bit compare of the held byte count with the credit
counter that stood at the head of the port search. The drop of a held selection
reads a one-hot copy of the held class, so its pause and PIR terms are an AND
and OR of eight bits. The compare of the port deficit with the held packet
still heads the port search beside them, and the scheduler's layout shows
whether that path is met. Its next value has one
source for each way the held selection can change, and each is compared in
the class level beside the held selection's own next-value select, with the
credit counter's next value from the port level, which comes from registers
only (the launch register, ``credit_return_r`` and the commit's delayed pulse):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Next held selection
     - Compare
   * - kept
     - ``hold_bytes_r`` of the port
   * - look-ahead taken up at a grant
     - ``look_bytes_r`` of the port
   * - a selection put into an empty hold register
     - the candidate bytes of each of the port's eight classes, picked by the
       class select's index
   * - a caught packet put into an empty hold register
     - the byte count of the dequeue event

The grant, a drop and a commit then pick among these as they pick the held
selection's next value, so ``fit_r`` always matches ``hold_bytes_r`` and
``credit_r`` of its cycle. The catch still compares the event's bytes with
``credit_r`` directly, because the event arrives in the cycle of the catch.

Each shaper takes its charge from its own pair of registers. The launch
register drives the 54 shapers' charge registers, which stand beside their
buckets, so the wide fan-out of the launch's class, port and byte count ends
at a register, and the bucket's add, cap compare and select start from local
flops. The charge stage also forms, for each bucket, the rate's integer byte
part less the charge and the burst less the charge, both over the upper 26
bits of the bucket, because the charge has no fraction bits. It forms them in
every cycle, with or without a charge, from the same configuration inputs of
the same cycle as the registered rate fraction and cap limits, so at a commit
the whole rate and burst change together, from the bucket update of the cycle
after the commit pulse (the bucket values of t + 3 in the terms of the
specification). In reset these registers take the rate and the burst with no
charge, so the reset reaches them at their inputs and not ahead of the
subtract.

A bucket is held in three segments: the 16 fraction bits and the low and high
13 bits of the byte part. The carry out of the fraction add and the carry out
of the low add are registered and taken by the next segment in the next cycle,
so the bucket is the sum of the three segments and the two carries, and no add
spans more than one segment in a cycle. Synthesis builds the adds of the
bucket as ripple chains whatever segments the RTL draws within one cycle, which
is why the carries are registered. The cap test compares the held segments
with the cap less the rate less the two carries. The four limits, one for each
pair of carries, are formed in the charge stage, and the carry flops pick one,
so the test is a compare of flops beside the adds. The conformance seen by the
class and port selections is the sign of the bucket, and the debt test of the
charge reads its upper two bits. Both are kept in flops of their own, formed
from the high sum and a step of up to two, its own carry and a carry that
fills the low half, so they are exact for the bucket of their cycle.

A port's next launch can follow two cycles after
its last, and its grant in between would see its buckets without that last
charge, so a port with its shaper enabled also waits in the second cycle after a
launch (``spent_r``), like a port in the cycle after its launch, and keeps its
place in the round. That is one launch in three cycles, above the 0.259 per
cycle of 64-byte packets at 100 Gb/s. A class launches again no earlier than
its queue's dequeue event, ``QM_EVT_LAT`` cycles after the launch, and its
grant then sees the charge. A charge is skipped while the bucket is past its
debt floor (2^24 bytes), tested on the bucket in the cycle the charge is
registered. Ports launch at least two cycles apart and classes three, so no
other charge of the shaper is in flight at that test, and the bucket ends at
most one packet below the floor.

The class search runs in a commit cycle like in any other, and the commit only
drops its result (the held selections, deficits and pointers that it would
write), so the commit input joins the class level at its registers and not
ahead of its search.

The credit counters are reset to zero, and the first cycle after reset adds
``PORT_CREDIT_INIT`` through the same path as a commit that changes it, so the
reset does not select the counter's next value ahead of its adder. What that
cycle adds, ``PORT_CREDIT_INIT`` after a reset or its change after a commit, is
registered whole in the cycle before, so no select stands ahead of the adder
either. Launches are
held off far longer than that by the deficit clear after reset.

The per-queue bitmaps (backlog, busy, the newest head-byte table, cover, owed
and known) are the widest fan-out of the queue level, because an event's queue
number is decoded over all 1,024 queues. The enqueue event is registered where
it enters the scheduler and goes to the queue level one cycle later. No hazard
follows, because the queue manager sends an enqueue event only for a queue with
an empty H and no launch in flight, so no dequeue event of that queue can fall
in the cycle of delay. The dequeue event keeps its direct path to the class
level, where the catch compares it with the 48 waiting queues and may launch
in the event's cycle, but its writes to the per-queue bitmaps are made a cycle
later from a register. Every reader of the bitmaps (the visit's search sets,
the V2 stage, the strict-backlog flag and the next values) reads them through
one layer that applies the registered event, so the bitmaps read as current
in every cycle and no visit sees a stale bit. The next values are formed from
that layer too, so writes of the same edge keep their order (the event first,
then a launch, a visit result and a commit). The commit loads only the mode
bitmaps (``STRICT`` and whether the quantum covers every packet) and clears
every known flag, after the deferred event and the visit result have been
applied. A deferred event that lands in the cycle after a commit sets no known
flag, so its queue takes the slow path at its next visit, because the
``STRICT`` value that the event saw is no longer held. The decode of the event's queue
then starts from a register. The second stage of each find-first-set search
picks its block with a one-hot priority select instead of a chain, and whether
any block holds a candidate, above the last queue or at all, is registered in
the first stage, so the V1 select of the queue to read starts from flops.

At 1,024 queues the layout keeps the core at 35% utilization, because at 45%
the router left 447 DRC violations, and it repairs hold with a 20 ps margin,
because the deficit macro's write address missed BC hold by 1.1 ps at 256
queues with none (``syn/config.mk``). At full size it has 453,293 cells,
routes with no DRC violation, is proved equal and meets hold at both corners
(WC +48.7 ps, BC +13.7 ps), and it misses WC setup by 124.1 ps
(``make pnr PNR_UNITS=sched``). Read with the WC tree's own span on the port
clock, as the corner report reads it, the latest endpoints are the cap limits
that the class shapers form from the configuration inputs
(``u_class.g_class_shaper[3].u_shaper.limit_high_carry_r``, -124.1 ps, and
-113.7 and -104.6 ps in two more class shapers), which the constraints give 30%
of the period outside the block. Outputs meet there (``o_qcfg_rd_qid``
+124.3 ps). The total negative slack of the flow's final report is
-138,521 ps, so the unit has many paths beyond these.

Dequeue
-------

The launch pulse reserves an entry of an eight-entry descriptor queue, and the
descriptor arrives in that entry ``QM_LAUNCH_LAT`` cycles later. The queue's
ready output is low once seven entries are held, so a launch granted on it
still finds an entry while the launch of the previous cycle is in flight. Two
walking slots take descriptors in launch order. A slot issues one pair read per
cycle from the queue head or from a returned link. The slot that took its packet
first reads whenever it has a read ready and the skid store has room, and the
other slot reads only in the cycles it leaves, so a throttled stream carries the
packets nearly one after the other in launch order. A packet of a port whose
earlier packet is still walking issues no read until that packet has issued its
last. A slot takes its packet even while the cell buffer holds reads off, so
both slots can hold a packet that has not read yet. The packet taken later then
waits for the first read of the other.

A link returns ``CB_LINK_LAT`` (2) cycles after its read and is sent on as
the next read in the same cycle, so one packet reads at most once every two
cycles, and packets of n beats of one port alone are read at up to n beats
every 2n - 1 cycles. The link comes straight from the cell buffer's link RAMs
through its bank select, and the path ends in the cell buffer's read register.

Read data returns in order into the skid store of five entries, whose first
entry is the egress output register. A slot reads only while the beats held
in the store and the reads in flight are fewer than five, which covers the
four cycles from a read to the cycle in which its beat can leave, so the stream
can take a beat in every cycle. The output register loads when it is empty or
its beat is accepted, from the next stored entry or, when none is stored, from
the data returning in that cycle. A returning beat therefore reaches the
stream in the cycle after its return, as it did through the store alone.
``o_eg_tdata``, ``o_eg_tkeep``, ``o_eg_tlast``, ``o_eg_tdest`` and
``o_eg_tuser`` are register outputs, with the keep mask formed before the
register. ``o_eg_tvalid`` is its register ANDed with ``i_rst_n``, because the
specification requires it low in every cycle of a reset and a register cleared
by a synchronous reset is still high in the first. This AND is the one egress
path from an input, and its input should be buffered from the port apart from
the reset tree. Synthesis of the unplaced netlist leaves ``i_rst_n`` untimed
(see Constraints), so only the layout times this path. ``i_eg_tready`` reaches
only the load enables of the output register and the store's read pointer.

Beats leave in the order they were read. After ``i_eg_tready`` was low, the
store can hold a beat of the newer packet ahead of a later beat of the older
one, and the newer beat leaves first.

A descriptor that arrives in cycle F (the launch plus ``QM_LAUNCH_LAT``) is in
the queue head in F+1, where a free slot takes it and issues its first read.
The read returns in F+4 and the beat is on the stream in F+5, nine cycles after
the launch (``LAUNCH_EG_MIN``). The dequeue sends the scheduler a registered
pulse for every beat accepted on the egress stream, and the scheduler's count
of beats launched and not yet sent includes every beat read into the skid
store, so the read latency changes the egress window only by the time a beat
spends in it.

Registers
---------

The APB slave (``sht_regs_apb``) takes a transfer in its setup phase. Flop
registers in ``sht_regs_cfg`` and ``sht_regs_status`` hold about 13,000 readable
bits, and their read select is too deep to run from ``i_apb_paddr`` to the read
data register in one cycle, so a read is spread over three cycles.

.. list-table:: Read of a flop register
   :header-rows: 1
   :widths: 14 20 66

   * - Cycle
     - State
     - Work
   * - s (setup)
     - ``ACC_IDLE``
     - The hit decode runs from ``i_apb_paddr`` (a few gates) and decides
       between a flop read, a PSLVERR answer and a table access. The decoded
       address of a read is registered (in ``sht_regs_cfg`` the group, a
       one-hot element select and the word, in ``sht_regs_status`` the
       register select), and ``prdata_r`` is cleared, as it is in the setup
       of every transfer.
   * - s + 1
     - ``ACC_FLOP_SELECT``
     - Each register group of ``sht_regs_cfg`` selects its word from the
       registered address and registers it (``group_rdata_r``), and
       ``sht_regs_status`` registers its word (``read_data_r``). Clear-on-read
       counters are cleared and pool watermarks restart in this cycle, from
       the same registered select.
   * - s + 2
     - ``ACC_FLOP_MERGE``
     - The hit group's word is taken by the registered group (``read_group_r``)
       and the words of ``sht_regs_cfg`` and ``sht_regs_status`` are ORed
       into ``prdata_r``.
   * - s + 3
     - ``ACC_RESP``
     - ``o_apb_pready`` is high and the transfer completes.

The first level selects among at most 288 words (the egress class group, 48
classes of six words) and the second among ten group words. Class usage
(``ICLASS_USAGE``) comes from admission's ports, which keep 30% of the period
outside the unit, so it forms a group of its own with a plain 48-way select. In
a first layout (``make pnr PNR_UNITS=regs``) it shared the group of the class
thresholds and missed WC setup by 20.4 ps from ``i_iclass_shared`` to
``group_rdata_r``. Full-size synthesis (``make synth``) then has no path from
``i_apb_paddr`` among its latest, and the only endpoints of the register block
among the 5,000 worst by ideal wires are the read addresses of one port of the
queue table, which come from the scheduler's queue visit. Writes stay in the
setup phase, as before. Their decode from ``i_apb_paddr`` reaches only the
write enables, not a wide select, and a write with PSLVERR, an unmapped access
and a write to ``QSTAT`` or ``STATS`` still answer in cycle s + 1. A read with
PSLVERR never enters ``ACC_FLOP_SELECT``, so it clears no counter.

A clear-on-read counter returns the value it holds in cycle s + 1 and is loaded
with that cycle's increment. The read's registered select and the state
``ACC_FLOP_SELECT`` form the clear, so no path from ``i_apb_paddr`` reaches the
counters. A reset that cuts a read returns the slave to ``ACC_IDLE``, where it
waits for a new setup phase, so the APB requester must be reset with the block. Since the slave takes one transfer at a time, no write and no other
read can meet a flop read between cycles s and s + 3.

An access to one of the RAM windows waits in ``ACC_TABLE_WAIT`` while
``INIT_DONE`` is clear or ``COMMIT_BUSY`` is set, and it is then sent to the port
that serves its window. A write to ``QSTAT`` or ``STATS`` is refused with PSLVERR
at once and does not wait.

.. list-table:: Ports behind the RAM windows
   :header-rows: 1
   :widths: 30 70

   * - Window
     - Served by
   * - ``QCFG``, ``MCAST``
     - the APB copy of the shadow bank in ``sht_regs_table``, with a
       read-modify-write for a write
   * - ``QSTAT_ONCHIP``, ``QSTAT_MIN``, ``QSTAT_DRAM``
     - the counter read port of admission (``o_cnt_rd_valid``)
   * - ``QSTAT_STATE``
     - the state read port of the queue manager (``o_qstat_rd_valid``)
   * - ``STATS`` except ``STATS_WMARK``
     - the read port of the statistics unit (``o_stats_rd_valid``)
   * - ``STATS_WMARK``
     - the counter read port, then the statistics read port with the queue's
       occupancy as the restart value

Every read port of a table has its own copy of both banks, and the two banks of
one port are instantiated together (``g_port[*].g_bank[*]``), so they stand side
by side in the macro columns. The banks take their writes a cycle ahead
(``WRITE_AHEAD`` of the 1R1W wrapper, under RAMs below), so each copy's write
enable, address, data and mask come from registers beside its own macros. To
form the write data that early, an access reads its entry from the APB copy in
the last cycle of ``ACC_TABLE_WAIT``, announced by ``o_qcfg_op_prep`` or
``o_mcast_op_prep``, instead of in ``ACC_TABLE_ISSUE``, and the copy holds the
word until the write. The refresh reads the copy one entry ahead of its bank
write, starting in the cycle of the commit, in which the APB slave is answering
the commit write and makes no table access. An access still writes the banks in
``ACC_TABLE_READ``, and the refresh writes entry n in the cycle n + 2 after the
commit.

``COMMIT_BUSY`` is the OR of the refresh flags of the per-queue and multicast
tables. It is high for 1,025 cycles from the cycle after the commit, which are
the 1,024 reads of the per-queue active bank and the write of the last entry.
A table access that was held completes three cycles after ``COMMIT_BUSY``
clears, and a ``QSTAT`` or ``STATS`` read completes once its port has answered.

Migration
---------

The spill engine owns every segment. It starts one when the queue manager
reports a queue entering ``SPILLING``, decides every later state change, and
sends the queue manager a command for each: close, splice when S has drained,
or abandon. The queue manager owns the state itself, because enqueues are
routed by it, and reports each change and each append to T back as a
migration event. Refill reads the blocks that the spill engine reports written
and reports each block back when its last burst has committed. The arbiter
picks which queue uses DRAM next and grants it to refill or to the spill
engine, and it multiplexes the AXI channels of the three DRAM users.

Every unit that needs per-queue configuration has its own read port of the
active per-queue table in the registers (``NUM_QCFG_RD`` ports, one-cycle read
latency), so no unit waits for another. The exit check of the spill engine
registers ``GLOBAL_CFG.SPILL_EN`` in the cycle of its table read, as admission
registers its flop fields, so a commit never gives one check the queue fields
of one configuration and the global enable of the next.

.. list-table:: Connections between the migration units
   :header-rows: 1
   :widths: 22 18 60

   * - Net
     - From, to
     - Meaning
   * - ``enq.spill``
     - admission via ingress, queue manager
     - the copy is lossy, spill is enabled for its queue and O_q after its
       charge is above ``SPILL_TH``
   * - ``mig_evt`` (``mig_evt_t``)
     - queue manager, spill
     - one per cycle at most: append to T (with the packet's cells), start,
       re-spill, closed, spliced, splice refused
   * - ``mig_cmd`` (``mig_cmd_t``), ready
     - spill, queue manager
     - close, splice (carried out only while ``CLOSING``), abandon (splice from
       either state); the queue manager answers with an event. A command or
       refill append waits in a holding register for the first free
       enqueue-side cycle, and its event follows it by ``QM_EVT_LAT``, normally
       three cycles after acceptance
   * - ``dram_room``
     - block manager, queue manager
     - at least four blocks can be allocated, used for start and re-spill
   * - ``sp_req`` (``sp_req_t``: qid, room), ready, ``sp_stop``
     - spill, queue manager
     - pop of the head of T on the dequeue side, taken only when T is not
       empty, the head's cells are at most the room, the head is lossy in
       the active modes and ``sp_stop`` is clear. Ready is low in a cycle with
       a launch, for two cycles after a pop of the same queue, and while a
       splice or abandon of that queue waits. A request is held until ready,
       and ``sp_stop`` is not part of it
   * - ``sp_ack`` (``sp_ack_t``: qid, taken, stopped, empty, lossless, cells)
     - queue manager, spill
     - the answer to every pop, two cycles after acceptance, from the write
       stage
   * - ``sp_resp`` (``sp_resp_t``: qid, descriptor)
     - queue manager, spill
     - the descriptor of a taken packet, ``QM_LAUNCH_LAT`` cycles after
       acceptance, sent with its release with ``spill`` set to admission
   * - ``evt_enq``, ``evt_deq`` with ``h_cells``
     - queue manager, scheduler
     - cells held in H after the operation. ``evt_enq`` is sent only when H
       gains a head, and ``evt_deq`` after every launch
   * - ``hcnt`` (qid, cells), ``evt_deq``
     - queue manager, refill
     - cells held in H after every enqueue-side change of H (ingress or refill
       append to H, splice, abandon), sent with ``evt_enq`` timing. When a
       launch of the queue meets the change, only ``evt_deq`` is sent and it
       covers both
   * - ``rfa`` (``qm_enq_t``), ready
     - refill, queue manager
     - append of a committed packet to H, sent only after admission has taken
       the commit event of the burst that holds its last cell, so the
       descriptor is counted in D before the packet can be launched
   * - ``seg_start`` (``seg_start_t``)
     - spill, refill
     - the first ``BLK_AHEAD`` blocks of a new segment
   * - ``blk_written`` (qid)
     - spill, refill
     - the next block of the segment is written, with its own and every
       earlier write response back
   * - ``blk_done`` (qid)
     - refill, spill
     - the last burst of a block has committed, and refill has freed the block
   * - ``abandon_req`` (qid), ``abandon`` (qid, pops)
     - refill to spill, spill to refill
     - a header read failed twice, once per segment and only while the
       segment's reads are not withdrawn; the spill engine abandons the
       segment and tells refill to flush the queue, with the packets it has
       popped since the queue's last abandon
   * - ``wr_err`` (qid)
     - spill to refill
     - the first failed write of a live segment, three cycles after its
       response on the bus. The spill engine finds the queue from the write
       ID. It is sent ahead of the abandon, which waits for the turn in
       progress
   * - ``rf_work``, ``sp_work`` (bit per queue)
     - refill, spill, arbiter
     - the queue has a burst that can be issued, or may take a spill turn.
       Both vectors are cleared while their engine cannot take a grant
   * - ``rf_pend``, ``sp_pend`` (bit per queue)
     - refill, spill, arbiter
     - the same work bits without the engine's busy mask. The arbiter keeps a
       deficit while either bit is set
   * - ``abandon_pend`` (bit per queue)
     - refill, spill
     - an abandon of the queue is waiting to be reported to admission. The
       spill engine takes no turn of the queue meanwhile, because the report
       clears DQ_q and a pop of the new segment must come after it
   * - ``ar_cancel`` (bit per tag), ``ar_drop`` (tag)
     - refill to arbiter, arbiter to refill
     - the tags of a queue whose abandon has been asked for or reported, or
       one of whose writes has failed, and of bursts issued for it until the
       abandon ends. Such a queue asks for no grant meanwhile. The arbiter drops
       such a read at the head of its AR buffer unless ``ARVALID`` is already
       high for it, and refill takes the 16 beats of a dropped read off its tag
   * - grant, result
     - arbiter, refill or spill
     - a granted queue is served once; the result says whether a burst was
       issued or a turn taken, so the arbiter charges the deficit only then
   * - ``alloc`` request and answer, ``free``
     - spill and refill, block manager
     - one allocation outstanding, answered two cycles after the request (four
       when a tail row is read back); frees from spill (blocks ahead) and
       refill (committed blocks)
   * - ``seg_drop`` (qid, packets)
     - refill, statistics
     - packets lost with an abandoned segment, sent when admission takes the
       abandon event
   * - ``sp_rel`` (``spill_rel_t``: qid, cells, min cells, cells per pool), ready
     - spill, admission
     - the cells of popped copies read from the cell buffer for one block, by
       each copy's charge, sent from a register before the block is handed to
       the write side; an abandon sends the cells it read and dropped before it
       is reported. Ready is low in a cycle with a launch release
   * - ``occ_rd``
     - spill, admission
     - O_q and DQ_q of one queue, two cycles after acceptance, from copies of
       the counter RAMs without bypass
   * - ``rf_evt`` (``rf_evt_t``), ready
     - refill, admission
     - reservation (answered the next cycle), commit, class DRAM release,
       abandon. Ready is low in a cycle with a launch release or a read
       release. The class
       releases of a burst are sent before its commit
   * - AXI sub-channels
     - spill, refill, block manager, arbiter
     - spill writes with IDs 0 to 31, refill reads with its tag as ID, ring
       bursts with ID 64; the arbiter gives ring bursts priority and keeps W in
       AW order

The block manager keeps each of its caches in a 64 x 320-bit 1R1W RAM, one ring
beat of 16 indices per row. Freed indices collect in a 15-entry staging row in
flops. Allocation takes the counter first, then the head cache, and, with the
ring empty and no ring read in flight, the staging row or the newest tail row
moved back into it. A ring write reads the eight oldest tail rows, which stay
in the cache until the write response. The free count behind
``DRAM_FREE_BLOCKS`` is a flop counter that adds, in one adder, a step looked up
from the cycle's free, allocation and discarded ring bursts. The arbiter keeps
its deficits in a 1,024 x 10 RAM with a flop per queue that is cleared while the queue has no
work, and it searches the work bitmaps with a two-stage rotating find-first-set
that runs ahead of the current queue. The look-ahead reads the weight of the
queue it finds through the arbiter's port of the per-queue table, and every
take loads that quantum, also when the look-ahead finds the current queue
again. In the cycle of the commit pulse the port reads the current queue's
weight instead, which sets the quantum from the next cycle on, and the
look-ahead results of the old configuration are dropped, so no queue is taken
in that cycle or the three after it. The arbiter's AW, W and AR outputs pass through
two-entry buffers and R through a two-beat buffer, so no ready at the AXI ports
depends on a valid. A refill read is not shown for the first time while a
failing refill beat is in the R buffer or left it less than three cycles
before, which is when refill has marked the tags of a queue whose header read
failed twice. Nor is one shown in the three cycles after a failing response to
a spill write, which is when refill has marked the tags of the write's queue.

Refill keeps its per-queue issue state, each queue's open packet and the rest
of the header of the block each queue is committing in three 1,024-entry RAMs,
and its 64 tags in flops. A grant is checked in two cycles, reserved, and
written back with its read address queued. The first cycle reads the queue's
state, its H and its ``QCFG_REFILL`` entry and registers ``REFILL_POOL_SIZE``.
The second decides, and every configuration field it uses comes from the first,
which is the decision cycle. While other state operations hold the evaluation
back, the table is read again in every cycle, and only the last read counts. A
refused reservation ends the grant as unused with nothing written back. Header
beats go to a 64-entry store by tag and other beats to the cell buffer through
an output register, and the cell numbers returned are kept by tag and beat.
Bursts commit one slot per cycle, round robin over the tags that head their
queue with every beat landed.
The commit of a burst 0 copies ``COUNT`` and the slot entries of bursts 1 to 3
(365 bits) from the header store to the queue's word in the third RAM, which
the later bursts of the block read at their commit. Every tag, that of a
header included, is therefore freed once the issue side has applied its
commit. Because a queue commits in issue order, one word per queue is enough. A refill free leaves the cell buffer in the first cycle in which its
bank has no dequeue or spill link read and no returned row, and the freed
cell's link comes back in the next cycle, which lets an abandon walk the cells
of a packet that was not yet appended.

Written blocks from the spill engine wait in a four-entry queue. A segment
start is registered as it arrives, and in the next cycle it takes its queue's
pending-abandon bit, less an abandon of its queue that ends in that cycle, and
moves to one of six slots (``sht_refill_starts``). The bit is selected from
the registered queue number, because the 1,024-to-1 select does not fit
behind the input delay of the port. A slot whose queue has an
abandon queued waits until refill's abandon of that queue ends, and the other
slots pass it, lowest first, through a head register into the state pipeline,
three cycles after the start arrived at the earliest. The abandon therefore
clears the old segment's state before the new segment is loaded, and the new
segment is loaded before any of its blocks can be reported written, since the
spill engine takes no turn of a queue and reports no block of it written while
its abandon is pending. A queue that starts again while its abandon waits can
also close, splice and start once more before the abandon ends. The later
start then replaces the waiting one, whose blocks the splice returned
unwritten, so the slots hold at most one start per queue.

A header beat that fails for the second time asks for the abandon of its
segment only when its tag is neither flushed nor withdrawn (by an abandon
request, an abandon or a failing write of its queue), and not while a request
for the same queue is in the output register, which the withdrawal does not
yet show. A segment is therefore asked for once, and a read of a segment that
is already being abandoned is discarded like any other read in flight.

Packets lost with a segment are counted as the spill engine's pops less
refill's appends. Both counts run modulo 2\ :sup:`17` from the queue's last
abandon, through segment starts and splices, and refill keeps its count with
the open packet of the queue. Refill takes the difference only after it has
waited for its commits to go quiet, so a burst that commits after the failing
response appends its packets to H and they are not counted. A packet whose
cells span blocks is counted once, because only its append is counted.

The spill engine keeps its per-queue state (T cells, the popped packet's place
in its chain and its charge, the blocks allocated ahead, blocks written and not done, blocks
in flight, packets popped since the last abandon) in one 1,024-entry RAM with one update per cycle,
and its queue flags in 1,024-bit bitmaps. The update chosen in a cycle is
registered before the RAM is read, with a copy of its queue number for each
slice of the RAM (five slices of near equal width), and the write address has
a register copy per slice too, so that no address net loads every macro. Appends to T of one queue are summed
in a register while a turn waits for the update slot, and the sum joins the
next update of that queue. The engine serves one turn at a time
(``sht_spill_turn``). Its pop stage holds one request, raises the next in the
cycle of the answer to the one before, and counts the cells claimed in the
open block, so it stops once they fill it and at most the last popped packet
is left unstaged when a turn ends. The descriptors of taken packets wait in a
four-entry queue for the walk (``sht_spill_walk``), and a pop is raised only
while that queue and the descriptors still to come leave room. Blocks are
staged in two 2 KB buffers, and up to eight blocks (32 bursts) are tracked in
flight. A block is reported written in the order blocks were handed to the
write side, which keeps each queue's order. A grant for another queue that
arrives during a turn is accepted and kept, and that queue's turn starts as
soon as the current turn is stored. An idle engine takes a picked abandon
before a grant of the same cycle and keeps that grant, whose turn starts when
the abandon ends, so the grant's queue number does not reach the queue flags
or the abandon pick in that cycle. A picked queue never shows work, so such a
grant is always for another queue. An abandon that has been picked goes ahead
of a kept grant when a turn ends at a store, unless the grant is for the same queue,
whose turn is then aborted. An abort is taken only from the load of a turn on,
because an idle engine still shows the queue of its last turn, whose segment
may be waiting for its own abandon. An abandon therefore waits behind at most one turn,
and one more for each abandon taken before it, while refill holds the queue's
reads and cells. A continuation is not taken while an abandon waits, so a
continued turn adds at most the one block granted before the abandon was
picked.

The turn tallies the cells it reads for the read release (``sht_spill_tally``).
It keeps the charge and pool of each taken packet's descriptor in a queue in
pop order, beside the walk's own queue, and counts every spill read that the
cell buffer accepts against the packet whose cells are being read, whether the
read stages or drops the cell. Every popped cell is read exactly once: a turn
aborted by an abandon reads and drops all it has popped before its store, so
only a turn that ended normally leaves a part-read packet for the abandon.
One event carries at most the block being filled and five popped packets
(the current one and four waiting for the walk), 751 cells, within the
10-bit fields. The charge and pool of a packet that is left
part read at a store are kept in the queue's state with its chain, and loaded
with it. A block's sums are sent once its staging has ended, while the header
block is allocated or in the hand-off, and the block is not handed to the
write side until admission has taken them, which costs one cycle per block
when no allocation is waiting. A turn that is stored without a block sends
its sums before the store. An abandon job first reads and drops the popped
cells kept in the queue's state, sends their sums, and only then reports the
abandon to refill and sets ``DRAM_LOST``, so the read releases of an abandoned
segment are all made before its DQ_q is cleared. The job leaves its drop state
in the cycle after admission takes the sums and reports in the next, so
``DRAM_LOST`` is set at least two cycles after the take.

A turn keeps a lower bound of its queue's T, loaded with the state and lowered
by every taken pop, and raises its continuation request from it. The request
is registered and decoded into the work bits through the same one-hot register
as the active queue, so the arbiter sees it two cycles later, and a grant that
finds the request gone is answered unused. With a continuation held, the pop
stage goes on to claim a second block, and the block ends once its 31 cells
have landed. The hand-off and a store of the queue's state follow as at the
end of a turn, the turn's counts restart with the answers of that cycle, and
the next block opens with the claimed cells less the cells already staged.
Answers and descriptors of pops raised before the end keep arriving through
the hand-off, the store and the open. A refused answer there is acted on only
when the head is lossless, and any other refused pop is raised again in the
next block.

An abandon reads the queue's written and in-flight block counts from the state
RAM as the blocks lost. A refill commit of the queue that arrives after that
read has been accepted, and before the blocks ahead are freed, finds the count
already cleared in the RAM, so the turn takes it off the lost count itself. The queue flags and commands
(``sht_spill_flags``) are written through per-group copies of the queue number
and flag values, so they land four cycles after a store, and the stored
queue's work bit is held off until then. A spill read is formed by the walk
and leaves from the read register in the next cycle, where it stays while the
cell buffer is not ready, so no path runs from an input of the spill engine to
its read request. The link of a pair comes back with its first cell, and a
link that arrives is formed into the next read in the same cycle, so the walk
of a packet takes one cell buffer round trip and one register cycle per pair
of cells. When the last cell of a packet waits for its link, the walk parks
it with its slot number and its packet's slot fields, takes the next packet
at once and reads it meanwhile. The parked cell's link is the first link to
arrive, and its read goes out ahead of the next packet's reads. Every read
carries its slot in its tag and lands there, so cells are staged in queue
order whatever order their reads took. One cell is parked at a time, and
only when the block has a slot left after it.

RAMs
----

In synthesis an array of more than 4,096 bits is built from macros and a
smaller one from flops. The single-port wrapper tiles an array on fakeram7
macros, 256 x 256 for widths over 64 bits and 2048 x 39 otherwise. The 1R1W
wrapper tiles it on fakeregfile macros of 128 words of 64 bits, with the upper
address bits choosing a row of tiles.

The 1R1W wrapper packs narrow columns into macro words. An array is split into
its whole 64-bit columns, a 32-bit half column when more than 32 bits remain,
and the bits left over. Each of the two narrow slices keeps a power of two of
entries in every macro word, as many as fit in 64 bits but no more than are
needed to fit the slice into one row of tiles. The low address bits select the
entry and the others select the word, so the split is a bit slice of the
address. A write drives the slice's data into every entry of the word and sets
the write mask (``wmask_in``) over the addressed entry only. A read registers
its entry select with the read address, as it does the row select, and the
entry is picked from the macro's output in the next cycle. The wrapper splits
an array only when the slices need fewer macros than whole columns do.

Packing never changes what a read returns. A read and a write of two entries of
one word in the same cycle leave the read entry's bits out of the write mask,
so the read returns them whether the macro gives the old or the new word in
that cycle, and a read and a write of one entry return the old entry as
without packing. The macro models take a set bit of ``wmask_in`` as a bit to
write, which the Liberty pin list does not state.

With ``WRITE_AHEAD`` set, the 1R1W wrapper takes a write one cycle before it is
made and holds it in registers of its own: the word address and data once per
slice, the write enable once per row of tiles, and the entry select of a packed
slice once per row and group of 16 bits. No gate then stands between a register
and a write pin of a macro, and no register drives more than one slice's macros.
A read and a write of one address still return the old word when the write is
made in the read's cycle. The register tables use it for their banks.

The fakeram7 macros have no write mask, so a packed single-port array would
need a read-modify-write, which takes the port for two cycles per write. The
single-port wrapper therefore does not pack. Of its arrays only the register
copy of the queue table would gain, from four macros to two with two entries
of 113 bits per word. The multicast table's copy fits one macro either way.

The table gives every array on macros at the configuration of ``sht_top``, as
counted by ``make synth``. A slice is written as its width times the entries
per word, and a slice of whole columns as its width alone. Bits used are those
of each slice's word, across its columns. Four copies of the queue table
(both banks of ``g_port[2]`` and ``g_port[3]``) are read only in their low 64
bits, so synthesis removes their upper column, and the ten copies take 128
macros instead of 160.
The block uses 517 fakeram7 256 x 256 macros and 2,069 fakeregfile macros in
all, by a full ``make synth`` that did not yet hold ``u_mcast_count.u_launched``.
The two rows of ``u_mcast_count`` are counted by ``make synth
TOP=sht_mcast_count``.

.. list-table:: Arrays on macros in synthesis
   :header-rows: 1
   :widths: 34 8 7 7 14 14 7 16

   * - Instance under ``sht_top``
     - Depth
     - Width
     - Copies
     - Macro
     - Slices
     - Macros
     - Bits used per word
   * - ``u_admit.u_qcnt.u_charge``
     - 1,024
     - 34
     - 1
     - fakeregfile 128 x 64
     - 32 x 2, 2 x 8
     - 5
     - 64 of 64, 16 of 64
   * - ``u_admit.u_qcnt.u_charge_occ``
     - 1,024
     - 17
     - 1
     - fakeregfile 128 x 64
     - 17 x 2
     - 4
     - 34 of 64
   * - ``u_admit.u_qcnt.u_charge_rsv``
     - 1,024
     - 17
     - 1
     - fakeregfile 128 x 64
     - 17 x 2
     - 4
     - 34 of 64
   * - ``u_admit.u_qcnt.u_credit``
     - 1,024
     - 59
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 59 of 64
   * - ``u_admit.u_qcnt.u_credit_copy``
     - 1,024
     - 59
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 59 of 64
   * - ``u_admit.u_qcnt.u_credit_occ``
     - 1,024
     - 42
     - 1
     - fakeregfile 128 x 64
     - 32 x 2, 10 x 4
     - 6
     - 64 of 64, 40 of 64
   * - ``u_cellbuf.g_bank[*].u_data_ram``
     - 2,048
     - 512
     - 32
     - fakeram7 256 x 256
     - unpacked, no write mask
     - 512
     - 512 of 512
   * - ``u_cellbuf.g_bank[*].u_link_ram``
     - 2,048
     - 33
     - 32
     - fakeregfile 128 x 64
     - 32 x 2, 1 x 16
     - 288
     - 64 of 64, 16 of 64
   * - ``u_cellbuf.u_free.g_bank[*].u_count_ram``
     - 2,048
     - 11
     - 32
     - fakeregfile 128 x 64
     - 11 x 4
     - 128
     - 44 of 64
   * - ``u_cellbuf.u_free.g_bank[*].u_fifo.u_ram``
     - 2,048
     - 11
     - 32
     - fakeregfile 128 x 64
     - 11 x 4
     - 128
     - 44 of 64
   * - ``u_dram_arb.u_dwrr.u_deficit_ram``
     - 1,024
     - 10
     - 1
     - fakeregfile 128 x 64
     - 10 x 4
     - 2
     - 40 of 64
   * - ``u_dram_blk.u_head_ram``
     - 64
     - 320
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 5
     - 320 of 320
   * - ``u_dram_blk.u_tail_ram``
     - 64
     - 320
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 5
     - 320 of 320
   * - ``u_ingress.u_beat_ram``
     - 16
     - 1,072
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 17
     - 1072 of 1088
   * - ``u_mcast_count.u_copies``
     - 65,536
     - 3
     - 1
     - fakeregfile 128 x 64
     - 3 x 16
     - 32
     - 48 of 64
   * - ``u_mcast_count.u_launched``
     - 1,024
     - 192
     - 1
     - fakeregfile 128 x 64
     - 192
     - 24
     - 192 of 192
   * - ``u_qm.u_deq.g_slot[*].u_first``
     - 1,024
     - 38
     - 2
     - fakeregfile 128 x 64
     - 32 x 2, 6 x 8
     - 10
     - 64 of 64, 48 of 64
   * - ``u_qm.u_deq.g_slot[*].u_next``
     - 1,024
     - 38
     - 2
     - fakeregfile 128 x 64
     - 32 x 2, 6 x 8
     - 10
     - 64 of 64, 48 of 64
   * - ``u_qm.u_deq.g_slot[*].u_second``
     - 1,024
     - 38
     - 2
     - fakeregfile 128 x 64
     - 32 x 2, 6 x 8
     - 10
     - 64 of 64, 48 of 64
   * - ``u_qm.u_deq.u_desc``
     - 65,536
     - 70
     - 1
     - fakeregfile 128 x 64
     - 64, 6 x 8
     - 576
     - 64 of 64, 48 of 64
   * - ``u_qm.u_deq.u_enq_view``
     - 1,024
     - 71
     - 1
     - fakeregfile 128 x 64
     - 64, 7 x 8
     - 9
     - 64 of 64, 56 of 64
   * - ``u_qm.u_deq.u_link``
     - 65,536
     - 38
     - 1
     - fakeregfile 128 x 64
     - 32 x 2, 6 x 8
     - 320
     - 64 of 64, 48 of 64
   * - ``u_qm.u_deq.u_state``
     - 1,024
     - 150
     - 1
     - fakeregfile 128 x 64
     - 128, 22 x 2
     - 20
     - 128 of 128, 44 of 64
   * - ``u_qm.u_desc_free.u_ring``
     - 65,536
     - 16
     - 1
     - fakeregfile 128 x 64
     - 16 x 4
     - 128
     - 64 of 64
   * - ``u_qm.u_enq.u_deq_view``
     - 1,024
     - 216
     - 1
     - fakeregfile 128 x 64
     - 192, 24 x 2
     - 28
     - 192 of 192, 48 of 64
   * - ``u_qm.u_enq.u_state``
     - 1,024
     - 181
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 24
     - 181 of 192
   * - ``u_refill.u_commit.u_cstate_ram``
     - 1,024
     - 111
     - 1
     - fakeregfile 128 x 64
     - 64, 32 x 2, 15 x 4
     - 14
     - 64 of 64, 64 of 64, 60 of 64
   * - ``u_refill.u_commit.u_rest_ram``
     - 1,024
     - 365
     - 1
     - fakeregfile 128 x 64
     - 320, 32 x 2, 13 x 4
     - 46
     - 320 of 320, 64 of 64, 52 of 64
   * - ``u_refill.u_land.u_hdr_ram``
     - 64
     - 497
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 497 of 512
   * - ``u_refill.u_land.u_landed_ram``
     - 512
     - 17
     - 1
     - fakeregfile 128 x 64
     - 17 x 2
     - 2
     - 34 of 64
   * - ``u_refill.u_queue.u_h_deq_ram``
     - 1,024
     - 17
     - 1
     - fakeregfile 128 x 64
     - 17 x 2
     - 4
     - 34 of 64
   * - ``u_refill.u_queue.u_h_enq_ram``
     - 1,024
     - 17
     - 1
     - fakeregfile 128 x 64
     - 17 x 2
     - 4
     - 34 of 64
   * - ``u_refill.u_queue.u_state_ram``
     - 1,024
     - 148
     - 1
     - fakeregfile 128 x 64
     - 128, 20 x 2
     - 20
     - 128 of 128, 40 of 64
   * - ``u_regs.u_mcast.g_port[*].g_bank[*].u_bank``
     - 256
     - 77
     - 2
     - fakeregfile 128 x 64
     - 64, 13 x 2
     - 6
     - 64 of 64, 26 of 64
   * - ``u_regs.u_mcast.u_copy``
     - 256
     - 77
     - 1
     - fakeram7 256 x 256
     - unpacked, no write mask
     - 1
     - 77 of 256
   * - ``u_regs.u_qcfg.g_port[*].g_bank[*].u_bank``
     - 1,024
     - 113
     - 10
     - fakeregfile 128 x 64
     - unpacked
     - 128
     - 113 of 128
   * - ``u_regs.u_qcfg.u_copy``
     - 1,024
     - 113
     - 1
     - fakeram7 256 x 256
     - unpacked, no write mask
     - 4
     - 113 of 256
   * - ``u_sched.u_queue.u_deficit``
     - 1,024
     - 18
     - 1
     - fakeregfile 128 x 64
     - 18 x 2
     - 4
     - 36 of 64
   * - ``u_sched.u_queue.u_deq_bytes``
     - 1,024
     - 14
     - 1
     - fakeregfile 128 x 64
     - 14 x 4
     - 2
     - 56 of 64
   * - ``u_sched.u_queue.u_enq_bytes``
     - 1,024
     - 14
     - 1
     - fakeregfile 128 x 64
     - 14 x 4
     - 2
     - 56 of 64
   * - ``u_sched.u_queue.u_quantum``
     - 1,024
     - 16
     - 1
     - fakeregfile 128 x 64
     - 16 x 4
     - 2
     - 64 of 64
   * - ``u_spill.u_state.u_state_ram``
     - 1,024
     - 267
     - 1
     - fakeregfile 128 x 64
     - 256, 11 x 4
     - 34
     - 256 of 256, 44 of 64
   * - ``u_spill.u_write.u_stage_ram``
     - 64
     - 512
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 512 of 512
   * - ``u_stats.u_bytes.u_count``
     - 1,024
     - 64
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 64 of 64
   * - ``u_stats.u_bytes.u_read_copy``
     - 1,024
     - 64
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 64 of 64
   * - ``u_stats.u_drops.u_count``
     - 1,024
     - 32
     - 1
     - fakeregfile 128 x 64
     - 32 x 2
     - 4
     - 64 of 64
   * - ``u_stats.u_drops.u_read_copy``
     - 1,024
     - 32
     - 1
     - fakeregfile 128 x 64
     - 32 x 2
     - 4
     - 64 of 64
   * - ``u_stats.u_marks.u_count``
     - 1,024
     - 32
     - 1
     - fakeregfile 128 x 64
     - 32 x 2
     - 4
     - 64 of 64
   * - ``u_stats.u_marks.u_read_copy``
     - 1,024
     - 32
     - 1
     - fakeregfile 128 x 64
     - 32 x 2
     - 4
     - 64 of 64
   * - ``u_stats.u_pkts.u_count``
     - 1,024
     - 64
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 64 of 64
   * - ``u_stats.u_pkts.u_read_copy``
     - 1,024
     - 64
     - 1
     - fakeregfile 128 x 64
     - unpacked
     - 8
     - 64 of 64
   * - ``u_stats.u_wmark_dec.u_wmark``
     - 1,024
     - 17
     - 1
     - fakeregfile 128 x 64
     - 17 x 2
     - 4
     - 34 of 64
   * - ``u_stats.u_wmark_rsv.u_wmark``
     - 1,024
     - 17
     - 1
     - fakeregfile 128 x 64
     - 17 x 2
     - 4
     - 34 of 64

Physical design
---------------

The full block is synthesized and timed at the slow corner by ``make synth``,
and is laid out unit by unit by ``make pnr``, because at about 970,000 cells it
is far past the 40,000 cells of a single layout. Every unit is taken from the
same sources with one flow configuration (``syn/config.mk``) and one set of
constraints (``syn/sht.sdc``), which synthesis reads too. Each unit keeps the
parameters it has at the top, except the three below, whose arrays are built
smaller. Their logic per bank, queue or row is the same as at full size, and
only the depth of the arrays and the widths of their pointers shrink.

The cell buffer is laid out with 8 banks of 512 rows. Eight is the fewest banks
that the bank pick takes, since it needs a power of two no smaller than its
six candidates. At 512 rows the count RAM (11 bits) and the free-list RAM
(9 bits) of a bank still pass the 4,096 bits at which the RAM wrapper takes a
macro, so every bank has the same RAMs as at full size, each with fewer
macros: four 256 x 256 data macros instead of sixteen, three link macros
instead of nine, and one count and one free-list macro instead of four each.
At 256 rows the count and free lists became arrays of registers (42,139
registers in 183,198 cells) that exist at no full size.

.. list-table::
   :header-rows: 1
   :widths: 18 30 26 26

   * - Unit
     - Full size
     - Layout size
     - Reason
   * - Cell buffer
     - 32 banks of 2,048 rows
     - ``NUM_BANKS`` 8, ``BANK_ROWS`` 512
     - 512 macros of 256 x 256 at full size
   * - DRAM block manager
     - caches of 1,024 pointers
     - ``CACHE_ENTRIES`` 256
     - the release lays out the block cache at a reduced size

The queue manager is laid out at its full size of 1,024 queues and 65,536
descriptors, with 1,207 register-file macros, and ``make pnr`` does not
complete it. At 35% core utilization its core is 999 um square, and the
macros stand in 44 columns with channels of 14.3 um, in the order of their
instance names, so the 1,024-entry tables that one state stage reads stand up
to 975 um apart with the deep descriptor and link RAMs between them. After the
clock tree the slow corner misses setup by 1,253 ps at 2,283 ends, on the
read gathers of the deep RAMs, on those state stages and on ports placed far
apart, and global routing stops with congestion on M6, the only horizontal
layer over the columns, about 41 minutes into the run. Columns ordered by RAM
group, with the ports in a band under the tables and a placement density of
0.35, also stopped in global routing. At 55% the macro columns would leave
channels of 6.6 um, below the 10 um that their pin escapes are given, so the
floorplan stops there. No routed figure exists.

Constraints
~~~~~~~~~~~

The clock ``core_clk`` has a period of 1,739 ps. Every port other than the
clock has a maximum delay of 30% of the period and a minimum delay of 20 ps,
both against the virtual clock ``core_clk_ports``. After the floorplan the
layout gives that virtual clock the arrival of ``core_clk`` at the registers,
as a neighbouring unit on the same tree would see it, so the port paths are
not charged with the whole insertion delay. During the layout that latency is
one range over both corners, from the earliest arrival at the fast corner to
the latest at the slow one, which charges a path between two ports with the
difference of the corners at setup and again at hold. The corner report
(``syn/corners.tcl``) therefore reads each corner with the earliest and latest
arrival of that corner's own tree, registers and macro clock pins included,
and takes the worst path of every path group, paths between ports among them.
The clock uncertainty is 50 ps for setup and 10 ps for hold.

The constraints hold one timing exception, for the reset. Before placement it
has no buffer tree and fans out to every register, so synthesis leaves it
untimed. The layout buffers it and times it like any other input.

Refill's layout adds one more. Its hold repair leaves the outputs alone
(``syn/port_hold.tcl``, before the clock tree). Against the range over both
corners, padding its 2,048 work and pending outputs would take the repair's
whole buffer budget and leave the rest RAM's macro inputs short of hold. The
corner report lifts the exception and times output hold with each corner's own
span, like every other path.

The register block keeps its outputs in the hold repair, since leaving them
to the corner report left the unit 53 ps short of hold at WC and 23 ps at BC, and padding
them against the range over both corners takes the repair's default budget of
buffers (20% of the instances) with register-to-macro write data still short.
A second hold pass with a budget of 60% follows the flow's repair after the
clock tree (``syn/hold_repair.tcl``) and after global routing
(``syn/hold_repair_grt.tcl``), where a setup repair then wins back what the
hold cells took. With ``make pnr PNR_UNITS=regs`` the unit has 235,971 cells,
routes with no DRC violation, is proved equal and meets timing at both corners
(setup WC +28.4 ps, hold BC +16.0 ps).

Flow
~~~~

A unit is synthesized at the slow corner, floorplanned with its macros placed
as described below, given a clock tree and routed, with timing repaired at both
corners. The slow
corner (WC) is the SS library at 0.63 V and 100 C and the fast corner (BC) the
FF library at 0.77 V and 0 C. The fakeram and fakeregfile macros have one
timing model, which serves both corners. The run stops at the final report, and
no GDS is merged. A unit passes when every net is routed, the router reports
no DRC violation, setup and hold slack are not negative at either corner, and
the routed netlist is proved equal to the unit's sources at the same
parameters. ``scripts/pnr_check.py`` reads these figures from the flow's
reports and fails on a report or figure that is missing, on a line it cannot
read, and on any miss.

Macro placement
~~~~~~~~~~~~~~~

The fakeram and fakeregfile macros have every signal pin on their left edge,
as an M4 square of the wire width on the M4 track pitch. Their own M4 power
straps run across the macro and end 0.048 um inside that edge, and a strap is
wide enough to ask for 0.072 um of spacing. No via may therefore land on a pin
or reach past its inner edge, and a pin is reached only from outside the macro.

In the units listed in ``MACRO_COLUMN_UNITS`` of ``syn/config.mk``, the macros
are placed by ``syn/macro_columns.tcl`` before the macro placer runs, which
then leaves them in place. The macros stand in columns, tallest first and in
name order, each column filling the core height before the next begins. Every
macro stays in orientation R0, with its pins facing a channel of standard cells
on its left, and the columns share the core width with their channels equally.
Each macro is placed with its pin centres on the M4 tracks and half an M5 pitch
off the M5 tracks, and with the nearest M3 track 0.003 um outside the outer
edge of its pins, where the router puts its access point. The script stops the
floorplan when a column does not fit the core or a channel would be narrower
than 10 um. The right edge of the core, which the last column takes, has no
ports. The register block keeps its 13,595 port bits off the left edge too,
where the column of its 256 x 256 macros would leave only M6 to cross it, and
places them one per M5 track on the top and bottom edges. With ports on the
left, the global route of ``make pnr`` overflowed by 23,768 tracks, almost all
on M6, and without them by 392, which detailed routing cleared. These units have their own core utilization and aspect ratio in
``syn/config.mk``, chosen so that the columns hold every macro.

The macros of the cell buffer stand in rows instead, set by
``MACRO_ROWS_cellbuf``, the least channel width in microns. The macros are
taken in the same order, and a row takes as many as the core width holds with a
channel of that width on the left of each. A row shares the width left over
among its channels, and the rows share the height left over among the gaps
between them and at the core edges. Every macro is R0 and on the grid above.
The macros block M1 to M4, so a column of macros is crossed only on M6, while a
row is crossed on M5 and M7 as well. The ports of the cell buffer take the top
and bottom edges, so that the read data of the banks gathers across the rows.

The cell buffer did not route in columns, where the 512-bit buses of its
fakeram macros overflowed the global route on M6. It had 361,455 tracks of
overflow at 512 rows per bank in a square core, 364,938 after the first extra
iteration in six columns of a core twice as tall as wide, and 40,371 at 256
rows after thirty extra iterations. The macro placer left 663 tracks of
overflow, but it turned the macros every way off the routing grid and set
register-file macros side by side 2.4 um apart, and the router still had 2,299
violations after its fourth iteration, 88% of them within 1.5 um of a macro's
pin edge. In rows with gaps of 22 um and the ports on the left edge, the read
data gathered at the left and 16,014 tracks of overflow remained. With gaps of
27 um and the ports on the top and bottom edges, 10,276 tracks remained, spread
over the core, and the router ended with no violation. With
eleven fakeram macros to a row, in a core wider than tall, the first global
route had 817,652 tracks of overflow against 502,544 with eight, and the worst
setup slack after the clock tree fell from -298 ps to -407 ps, so a row holds
eight.

A macro turned MY or R180 cannot meet both track offsets above. With M5 tracks
every 0.048 um and M3 tracks every 0.036 um, the two offsets of a pin on the
left edge fix where the M3 grid lies against the M5 grid, modulo 0.012 um, and a
pin edge facing right needs the opposite phase. A mirrored macro therefore has
an M5 track or an M3 track across its pins.

Each of these rules was found on the DRAM block manager and the multicast
counters. Placed by the macro placer, turned R180 and MX off the routing grid,
the DRAM block manager's macros left 1,311 router violations, 95% of them
within 1.5 um of a pin edge. With the pin centres on the M5 tracks, a via landed
on each pin and the escapes of a column shared one M5 track. Columns turned MY,
and columns whose M3 tracks crossed the pins, kept hundreds of violations at
their pins, while the columns placed as above had none. The multicast
counters, with all 32 macros placed so, routed with no violation, and so did
the DRAM block manager, with its 10 macros in four columns.

The spill engine is laid out at full size, with its 48 macros in six columns,
at 35% core utilization, and with its ports on the top and bottom edges at one
per track. Its read request leaves from registers, so no path runs from its
ports to the read request. While the link returned by the cell buffer passed
straight to the request, the core was kept at 45%, so that the clock tree
stayed at six levels and the spread of the tree's arrival over the corners
left that path its slack (at 35% the tree had seven levels and the path
missed). At 45%, with the read still from port to port and the present turn
logic, the router ended with 1,508 violations, and in a later run global
routing left 28,975 tracks of overflow, 15,962 after the repair of the
design, almost all of it horizontal over the two middle of its seven macro
columns, among the nets of the 1,024-bit abandon-pending input and the write
data (that run was ended by the host during global routing). A horizontal wire crosses
a column on M6 alone. At 35%, with the ports off the left edge, the overflow
was 11,191 tracks (10,351 on M6) and 5,918 after the repair, and the router
went from 12,354 violations in its first iteration to none. With the read
release, ``make pnr PNR_UNITS=spill`` routed it with no DRC violation, but it
missed setup at the slow corner by 18.2 ps, from the input port
``i_sp_grant_qid[0]`` through the work select and the idle abandon take to the
enables of the queue flags. An idle engine now takes a picked abandon ahead
of a grant of the same cycle and keeps the grant, so the grant reaches only
the turn engine's own registers, and the writer registers the DRAM base ahead
of its block address adder. Its hold is repaired with a 20 ps margin, because
one register-to-register bit then missed BC hold by 0.8 ps without one. With
``make pnr PNR_UNITS=spill`` it has 188,722 cells in 35,788 um\ :sup:`2`,
routes with no DRC violation, is proved equal and meets timing at both
corners (setup WC +46.8 ps, hold BC +15.3 ps).

Refill is laid out at full size, with its 98 register-file macros in columns,
at 35% core utilization. Its hold is repaired with a 20 ps margin, because a
write-data bit of the rest RAM's macro, driven from the register beside it,
missed BC hold by 0.5 ps without one, and its repair leaves output hold to the
corner report (see Constraints). With ``make pnr PNR_UNITS=refill`` it has
126,397 cells in 43,637 um\ :sup:`2`, routes with no DRC violation, is proved
equal and meets timing at both corners.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20

   * - Corner
     - Setup slack (ps)
     - Hold slack (ps)
   * - WC
     - 54.8
     - 56.4
   * - BC
     - 426.0
     - 14.3

The worst setup path runs from the read ID at the input port through the
tag's queue number to the abandon request of a header that failed twice.

Unit sizes
~~~~~~~~~~

The table gives each unit of ``sht_top`` at full size, as synthesized by
``make synth`` with ``SYNTH_UNIT_BORDERS=1``, which keeps the borders where the
layout cuts the block. Cells include the macros, and the area is that of the
cells and macros. The table was made on an earlier state, and of its units
only the spill engine has changed since. Without the borders, ``make synth``
gives 970,042 cells, 141,990 registers and 2,141,942 um\ :sup:`2` on this
state.

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 30 24

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um\ :sup:`2`)
   * - Multicast counters
     - 4,209
     - 297
     - 56 fakeregfile
     - 15,812
   * - DRAM block manager
     - 6,099
     - 1,469
     - 10 fakeregfile
     - 3,551
   * - Multicast
     - 6,092
     - 1,539
     - none
     - 818
   * - Statistics
     - 7,625
     - 1,493
     - 56 fakeregfile
     - 16,348
   * - Ingress
     - 9,535
     - 2,664
     - 17 fakeregfile
     - 6,002
   * - Dequeue
     - 19,115
     - 6,327
     - none
     - 2,867
   * - DRAM arbiter
     - 25,492
     - 3,864
     - 2 fakeregfile
     - 3,290
   * - Admission
     - 45,003
     - 5,683
     - 35 fakeregfile
     - 14,721
   * - Queue manager
     - 76,838
     - 4,844
     - 1,207 fakeregfile
     - 339,648
   * - Register block
     - 78,299
     - 22,482
     - 5 fakeram 256 x 256, 166 fakeregfile
     - 70,248
   * - Refill
     - 89,930
     - 18,087
     - 98 fakeregfile
     - 37,993
   * - Spill engine
     - 130,542
     - 24,680
     - 48 fakeregfile
     - 28,404
   * - Cell buffer
     - 222,909
     - 5,689
     - 512 fakeram 256 x 256, 544 fakeregfile
     - 1,579,218
   * - Scheduler
     - 292,421
     - 43,956
     - 8 fakeregfile
     - 35,050
   * - Whole block
     - 1,014,258
     - 143,074
     - 517 fakeram 256 x 256, 2,247 fakeregfile
     - 2,153,982

Three units are past 100,000 cells. In the scheduler, the state of the 1,024
queues takes about a third of the cells, the 54 shapers a quarter, and the
class level a sixth. In the cell buffer, the wrappers of the 32 data RAMs take
38%, each with an eight-way read select of 512 bits over its eight rows of
256 x 256 macros, and the select of one bank's 512-bit read data out of 32 and
the per-bank write-data selects take most of the remainder. In the spill
engine, the per-queue flags of the 1,024 queues take about half. These shares
come from an earlier synthesis of each of these units alone with every module kept,
which no make target runs.

Timing at full size
~~~~~~~~~~~~~~~~~~~

``make synth`` misses the 1,739 ps clock by 67 ps by its estimate of the
layout (wires, clock tree and port buffers), on the scheduler's path from a
class hold valid flag to the output queue number
(``u_sched.u_class.hold_valid_r[5]`` to ``u_sched.out_qid_r[4]``, -66.5 ps),
and so fails. On an earlier state of the same scheduler it missed by 48 ps
from a pass slack flag to the launch queue number, and with the unit borders
kept (``SYNTH_UNIT_BORDERS=1``) by 72 ps, from the launch valid flag to the
launch queue number. Estimates of one state differ by some tens of ps between
runs (from 1 ps to 67 ps with this scheduler). The rest of this section was
read on that earlier state. With ideal wires, before
any buffering, the worst slack is -7,062 ps, at the multicast counters' hit
flags (``u_mcast_count.old_entry_hit_r``, from the dequeue's
``out_desc_r``), followed by the scheduler's passed flag of a queue visit
(``u_sched.u_queue.cache_passed_r``) and the write pointers of the cell
buffer's free-list FIFOs.

The table below lists the four latest paths of each kind by the estimate of
``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 12 22 42 24

   * - Slack (ps)
     - Kind
     - Path
     - Unit
   * - -48.5
     - register to register
     - ``pass_slack_r[3]`` to ``launch_qid_r[1]``
     - Scheduler
   * - -48.1
     - register to register
     - ``pass_slack_r[3]`` to ``out_qid_r[1]``
     - Scheduler
   * - -45.1
     - register to register
     - ``pass_slack_r[3]`` to ``out_qid_r[7]``
     - Scheduler
   * - -44.5
     - register to register
     - ``pass_slack_r[3]`` to ``launch_qid_r[7]``
     - Scheduler
   * - 26.9
     - port to register
     - ``i_in_tuser[34]`` to the beat RAM's write data
     - Ingress
   * - 49.8
     - port to register
     - ``i_in_tuser[34]`` to the beat RAM's write data
     - Ingress
   * - 56.4
     - port to register
     - ``i_in_tuser[34]`` to ``u_ingress.out_r``
     - Ingress
   * - 56.6
     - port to register
     - ``i_in_tuser[34]`` to ``u_ingress.out_r``
     - Ingress
   * - 308.0
     - register to port
     - ``u_apb.state_r`` to ``o_in_tready``
     - Register block
   * - 653.0
     - register to port
     - ``u_status.irq_status_r`` to ``o_irq``
     - Register block
   * - 790.6
     - register to port
     - ``u_w_buf.head_r`` to ``o_axi_wdata``
     - DRAM arbiter
   * - 794.9
     - register to port
     - ``eg_data_r`` to ``o_eg_tdata``
     - Dequeue

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The netlist of ``make synth`` runs in four-state simulation with the
platform's cell models, timing checks off, and the macros' own models.
``make gate-smoke`` runs the top-level test ``smoke``. ``make gate-xcheck``
starts every register and RAM at X, holds the reset for 16 cycles with every
input idle, and from the first cycle after the reset checks in every cycle that
the valids, readies, XOFF, IRQ and the AXI and APB controls are known.

Assertions
----------

Every module ends with its assertions in a block that synthesis does not read.
They are concurrent assertions clocked on the rising edge of ``i_clk`` and
disabled while ``i_rst_n`` is low. The proof harnesses under ``formal/`` state
their properties once as immediate assertions for SymbiYosys and again as
concurrent assertions for simulation, and they take small instances through
the ``QUEUE_COUNT`` and ``DESC_COUNT`` parameters of the queue manager and the
``NUM_BANKS`` and ``BANK_ROWS`` parameters of the cell free list.

A ``disable iff`` on the reset does not cover a reset of one cycle. When the
reset is driven at the rising edge, the simulator starts an attempt at the
edge where the reset is sampled, as if the reset were already released, and
that attempt reads the state from before the reset. At the first edge after a one-cycle reset, ``$past``,
``$rose``, ``$fell``, ``$stable`` and ``$changed`` read the values sampled at
the reset edge, which again are those from before the reset. A reset of two
cycles or more is not affected, and a reset that arrives within an attempt
disables it. A small example showed the following.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Property after a one-cycle reset
     - Reset driven at the falling edge
     - Reset driven at the rising edge
   * - ``a |=> b``, ``a |-> ##2 b``, ``a |=> $stable(b)``
     - passes in the simulator and in Verilator
     - fails in the simulator, passes in Verilator
   * - ``a |-> $past(b)``, ``!$fell(b)``
     - fails in both
     - fails in both

A property that spans more than one edge therefore has ``i_rst_n`` in its
antecedent, and a property that looks back from its first edge to a signal the
reset changes also has ``$past(i_rst_n)`` for each edge it looks back to. Both
are sampled values, so an attempt is dropped only when it starts at an edge
where the reset is sampled or looks back to one. An attempt that starts at the
first edge after a reset is checked in full, so a fault in the first cycles
after reset still fires.
