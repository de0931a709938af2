Protocol models
===============

The migration of a queue between the on-chip buffer and DRAM involves the
queue manager, the spill engine, the refill engine, the DRAM block manager and
admission, and it is checked in Murphi before its RTL is written. The queue
manager pipeline, which reads a queue's state in one cycle and writes it two
cycles later, is checked in a second model, cycle by cycle. rumur turns each
model into a C verifier that explores every reachable state. Both models are
written at the smallest sizes at which requests meet on one queue, one block
pool, one refill pool and one set of read tags.

Running the models
------------------

``models/model.mk`` is a make fragment included by the top Makefile. From the
repository root the models run with::

   make -f models/model.mk model

or ``make model`` through the top Makefile. For each model the fragment runs
rumur, compiles the verifier with ``cc -O2 -mcx16 -pthread`` and runs it. The
target fails when a verifier reports an invariant, assertion, deadlock or
liveness failure, when it exits with an error, or when it runs longer than
``MODEL_TIMEOUT`` (300 s). Outputs (generated C, verifier, log with the error
trace) go to ``build/model/``, or to ``MODEL_DIR`` when it is set. The models
are not part of CI.

Results
~~~~~~~

The figures below were measured with ``make model`` on the project's 8-core
build host while seven other simulation and layout jobs kept its load average
near 45, with the verifier's default thread count and the 300 s limit of
``MODEL_TIMEOUT``.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - migration
     - 1,224,289
     - 5,685,687
     - 255 s
     - no error, no deadlock, liveness holds
   * - qm_pipeline
     - 1,987,298
     - 6,298,727
     - 167 s
     - no error, no deadlock

Both models finish within the 300 s limit at the sizes given below, so neither
was cut down further. Most of the migration model's run time is spent proving
its liveness property after the state space has been explored. Earlier slow runs used two verifier threads. On a
host with fewer cores the times grow roughly in proportion, and the target then
fails on its time limit rather than passing with a smaller model.

Migration model
---------------

``models/migration.m`` holds the messages between the units as atomic rules.
Each queue has its on-chip list H, its DRAM segment S and its staging list T,
and a migration state (NORMAL, SPILLING or CLOSING). S is made up of the packets
the spill engine has popped and not yet staged (two at most), the block it is filling, blocks whose writes are
outstanding, written blocks, read tags in flight or landed, and the packet
that refill is rebuilding. Every packet carries a ghost sequence number, which
is its distance from the next packet the queue must deliver. The number is
checked at every launch and decremented in every place when a packet leaves.

Rules
~~~~~

.. list-table::
   :header-rows: 1

   * - rule
     - action
   * - enqueue
     - admits a packet against the service pool and appends it to H when the
       queue is NORMAL, to T otherwise
   * - launch
     - pops the head of H, checks its sequence number and releases its cells
       from the service pool, or from the refill pool for a refilled packet
   * - spill enter, spill exit
     - NORMAL to SPILLING at the spill threshold; SPILLING to CLOSING when
       on-chip plus DRAM occupancy is under the exit threshold
   * - respill
     - CLOSING back to SPILLING at the spill threshold while S holds data and
       a block is allocated ahead, extending the same segment
   * - splice
     - when a CLOSING queue's S has drained, frees its block allocated ahead,
       appends T to H and returns the queue to NORMAL
   * - turn start, turn end
     - the spill engine serves one queue per turn; a turn ends at a packet
       boundary and writes its partial block with a short header
   * - spill pop
     - checks the active mode of the class of T's head packet; closes the
       queue if it is lossless, otherwise moves the packet into S and charges
       the queue and class DRAM counters. Pops run ahead of staging until the
       popped cells fill the open block, and each is checked against the room
       left after the packets popped before it
   * - spill stage
     - moves one cell into the staging block; a full block is written, the
       block allocated ahead becomes the next staging block and a new one is
       allocated
   * - write response
     - one per burst, OKAY or SLVERR (which has no effect on the protocol)
   * - refill issue
     - reserves one landing cell in the refill pool and issues one burst read
       with a free tag, only for a block whose writes have all completed and
       whose address is known from the header before it. A queue that does
       not hold the loan reserves while R + 1 is within the pool less the
       landing reserve. When that fails, a queue with a packet partly
       committed takes the loan if no queue holds it and R is within the pool
       less the reserve. The holder reserves while R + 1 is within the whole
       pool and only with no burst of its own issued and not committed
   * - read return
     - returns in any order across tags; data lands in a cell; a header error
       is retried once and ends the segment the second time
   * - refill commit
     - commits the oldest issued burst of the queue once it has landed,
       rebuilds packets and appends complete ones to H. The loan is given
       back when the commit leaves its holder with no packet partly
       committed
   * - commit lossless, commit done
     - COMMIT makes a class lossless; COMMIT_DONE rises when the class has no
       cells in DRAM, or when DRAM_LOST is set
   * - class dram clear
     - clears the class DRAM counters after DRAM_LOST once every queue's DRAM
       count is zero

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - model
     - design
   * - queues
     - 2
     - 1,024
   * - packets in flight per queue
     - 2 (queue 0), 1 (queue 1)
     - unbounded
   * - packet size
     - 1 or 2 cells (queue 1 always 2)
     - 1 to 144 cells
   * - ingress classes
     - 1
     - 48
   * - service pool, refill pool, landing reserve
     - 2, 4, 2 cells
     - set by registers, reserve 160 cells
   * - on-chip cells
     - 6
     - 65,536
   * - DRAM blocks
     - 3
     - up to 1,048,576
   * - cell slots per block, bursts per block
     - 2, 2 (one cell per burst, header in burst 0)
     - 31, 4
   * - blocks allocated ahead
     - 1
     - 4
   * - read tags
     - 2
     - 64
   * - header read errors per run
     - 2 (queue 0 only)
     - unbounded
   * - spill threshold, exit threshold
     - 2, 2 cells
     - per queue

The maximum packet fills the refill pool less its landing reserve, so the
ordinary part of the pool and the loan reach their limits with one packet per
queue.

Checks
~~~~~~

The invariants are:

* every on-chip cell is free or held by exactly one place (H, T, the popped
  packet, a landed tag or a packet being rebuilt);
* every block is free, lost, or owned by exactly one place (allocated ahead or
  one position of one queue's segment), and a staging block belongs to the
  spill turn;
* every admitted packet of a queue is held exactly once, counted where its
  last cell is, and launches leave in admission order;
* the queue on-chip, queue DRAM, class DRAM, service pool and refill pool
  counters equal what is held (class DRAM counters may only be higher while
  DRAM_LOST is set), and the refill pool counter never exceeds the pool;
* the loan holder has a packet partly committed and at most one burst issued
  and not committed;
* a class with COMMIT_DONE has no cell in DRAM unless DRAM_LOST is set;
* no packet is popped for DRAM while its class is lossless, and no cell of a
  class whose COMMIT_DONE has risen is staged unless DRAM_LOST is set (both
  as assertions in the rules);
* a NORMAL queue has an empty T and a drained S;
* a read tag points into its queue's segment.

rumur's deadlock check runs in its default (stuttering) mode. A liveness
property requires that from every reachable state a state can be reached in
which every queue is NORMAL and empty, every cell is free, and every block is
free or lost with no write outstanding. The rules that a state does not expect
end in an assertion.

Left out
~~~~~~~~

The model leaves out multicast and reference counts, lossless headroom,
XOFF/XON, WRED and queue thresholds other than spill and exit, the scheduler's
choice (any queue with a non-empty H may launch), the DWRR arbiter (any ready
rule may fire), the DRAM free-list ring and its caches (a block is allocated
from a free set), AXI channel handshakes and write data ordering, per-burst
lengths other than one cell, byte counts, and the timing of every operation.
Firmware turning spill off is not modelled separately. A data burst with an
error lands as usual. A class is only made lossless, never made lossy again,
and only one class exists, so a COMMIT affects every packet in T, in the spill
engine and in DRAM at once. Refill has no ``REFILL_TARGET`` and no limit of 16
bursts per queue other than the two tags. Every burst holds one cell, so no
commit both ends one packet and starts the next, and the loan is never kept
from one packet to the next.

Queue manager pipeline model
----------------------------

``models/qm_pipeline.m`` models the queue manager's tables and its enqueue and
dequeue pipelines. One rule is one clock cycle. In each cycle one enqueue-side
operation (ingress enqueue, enqueue that also starts spilling, refill append to
H, or splice) and one dequeue-side operation (launch from H or spill pop from
T) can be accepted.

A queue keeps H and T in two list slots, and a role bit names the slot that is
H. Each side owns its own state table, and a list holds the enqueue count less
the dequeue count of its slot. Counts wrap modulo 8, so emptiness and a single
packet are found by comparing counts.

.. list-table::
   :header-rows: 1

   * - table
     - written by
     - contents
   * - enqueue state
     - enqueue side, E+2
     - spilling flag, role bit, per slot an epoch bit, the first descriptor,
       the tail and the enqueue count
   * - dequeue state
     - dequeue side, L+2
     - per slot an epoch bit, the head with its valid bit, a next valid bit
       and the dequeue count
   * - first, second
     - enqueue side, E+2
     - per slot the descriptor pushed into an empty list and the descriptor
       pushed behind a lone head
   * - next
     - dequeue side, L+3
     - per slot the descriptor behind the head, from a link read
   * - link
     - enqueue side, E+2
     - the descriptor behind each descriptor

Every table behaves as the 1R1W RAM wrapper does. Read data arrives one cycle
after the address, and a read of an address written in the same cycle returns
the old data. The free list is a FIFO, and a freed descriptor can be taken in
the next cycle.

.. list-table::
   :header-rows: 1

   * - cycle
     - enqueue side
     - dequeue side
   * - E, L
     - takes a descriptor from the free list, reads both state tables
     - reads both state tables and first, second and next
   * - E+1, L+1
     - applies the bypasses, finds each slot empty or holding one packet,
       and pushes or splices
     - applies the bypasses, drops the head of a slot whose epoch differs,
       pops the head (the kept head, else first) and takes the new head from
       next or second
   * - E+2, L+2
     - writes the state, first or second, and the link of the old tail
     - writes the state, reads the link of the new head when two more
       packets follow it, frees the popped descriptor
   * - L+3
     -
     - writes the link data into next

Stage 1 of either side sees the writes of both state tables made in its own
cycle and in the cycle before, and the writes of first and second in the same
two cycles. The dequeue side also sees the next slot written in the cycle
before. The enqueue side applies a dequeue of the same queue accepted in its
own cycle first, and the dequeue side does not see the enqueue of its own
cycle.

A splice into an empty H, counting a launch in the same cycle, only flips the
role bit. Otherwise the head of T (the dequeue side's head while its epoch
matches, else first) is linked behind the tail of H, and also written as second
when H holds one packet. H then takes the count of T, the count of T is set to
the dequeue count, and the epoch of T is set opposite to the dequeue side's.

The operations follow the stalls of the units around the queue manager:

* a launch takes a queue with a packet in H, at least 3 cycles after the
  previous launch of that queue;
* a spill pop takes a queue with a packet in T, at least 3 cycles after the
  previous spill pop of that queue, and never in the cycle of a splice of
  that queue (a launch of the queue may come one or two cycles before it);
* a launch or spill pop takes a packet at least 3 cycles after the
  enqueue-side operation that put it in its list, because the scheduler and
  the spill engine learn of it from that operation's event at E+2.

The model checks that every launch and spill pop sees the packet count and
returns the descriptor of a sequential execution, in which the dequeue side
goes first within a cycle. After each enqueue-side operation the counts, tails
and spilling flag of both lists must equal the sequential ones. A dequeue must
never take its new head from a next slot whose link read is still in flight.
Whenever no operation of the queue is in flight, the tables must hold exactly
the sequential lists (count, head, second descriptor, links and tail), and
every descriptor must be free, in one list or in one dequeue in flight.

At the end of each cycle the state is put in a canonical form. Counts are taken
relative to the dequeue count of their slot, epoch bits are compared rather
than kept, and a queue with nothing in flight has its slots swapped so that
slot 0 is H and its dead fields cleared. A field that is cleared and then read
stops the verifier with an error.

The model has one queue and 3 descriptors, and descriptors are symmetric. With
a second queue the verifier did not finish within ``MODEL_TIMEOUT``, so a
bypass that ignored the queue number would not be found. The model leaves out
packet, cell and byte counts, the events to the scheduler and refill, releases
to admission, status reads, spill pops that the queue manager refuses (they
leave the state as it is), the migration
state other than the spilling flag (close, re-spill and a refused splice), an
abandon other than as a splice, and reset with the table clear.

Decisions
---------

The models needed these rules, which the architecture leaves open. The
specification takes them over.

.. list-table::
   :header-rows: 1

   * - subject
     - rule
   * - spill turns
     - The spill engine works on one queue at a time. A turn ends only at a
       packet boundary, and its partial block is then written with a short
       header, so only one staging block exists.
   * - partial blocks
     - A partial block is written only as far as the bursts that hold its
       header or cells. Refill reads every burst of a block before its header
       is parsed, reserves landing cells for each, and returns the unused
       reservation at commit.
   * - written blocks
     - The spill engine reports blocks as written in segment order, each once
       its own write responses and those of every earlier block have
       returned. Refill reads no other block.
   * - block addresses
     - Refill reads a block only after the header that points to it has been
       committed. The addresses of the first blocks of a segment are handed
       over by the spill engine.
   * - block pool empty
     - When no block can be allocated ahead as a staging block starts, that
       block is the last of the segment, and the queue closes when it is
       written. A CLOSING queue goes back to SPILLING only when it holds a
       block allocated ahead. Otherwise it stays CLOSING until S drains.
   * - pop size
     - A packet is popped only if the free slots of the staging block and the
       blocks already allocated ahead can hold it, otherwise the queue closes.
       At full size 1 + 4 x 31 = 125 slots can be fewer than 144 cells, so
       this guard is needed.
   * - pool release at pop
     - The pop releases the service pool before the spill read frees the
       cells. Until then the cells are held without a charge, and an ingress
       write or a refill landing that finds no free cell waits.
   * - landing loan
     - A landing reserve inside the refill pool is lent to one queue at a
       time, to a queue with a packet partly committed whose ordinary
       reservation fails. The holder reserves up to the whole pool with one
       burst in flight and gives the loan back when it has no packet partly
       committed. Its cells stay in the pool until the packet is launched,
       and another queue borrows only while R is within the pool less the
       reserve.
   * - header read error
     - The retry reuses the tag. The second error also ends the spill turn
       on that queue, dropping its popped packet. Tags of the queue that are
       in flight are flushed and stay allocated until their response, which
       lands nothing. Landed bursts of the queue are discarded even when they
       are older than the header. Every block of the segment still in S is
       counted as lost, including a block with writes outstanding, whose
       responses are still taken. The blocks allocated ahead are freed.
   * - class DRAM counters
     - After DRAM_LOST the class DRAM counters keep the cells of the lost
       segment until every queue's DRAM count is zero and are then cleared.
       While DRAM_LOST is set, COMMIT_DONE does not wait for them.
   * - write and data errors
     - The model counts a BRESP error and reads the block back as usual, and
       a data burst with an RRESP error lands. The specification has since
       made a BRESP error on a spilled block end its segment like an
       unrecoverable header, which the model does not cover.
   * - queue manager pipeline
     - Each side reads both state tables in stage 0 and writes its own in
       stage 2. Stage 1 takes the writes of both sides in its own cycle and
       in the cycle before as bypasses, and the dequeue side also the next
       slot written in the cycle before. Operations on one queue in one cycle
       are applied dequeue side first.
   * - splice and spill pop
     - A splice is never issued in the same cycle as a spill pop of the same
       queue (a pop leaves a packet in S, so S has not drained). The
       pipeline has no bypass for that pair, and the RTL asserts it.

Counterexamples
---------------

Each counterexample below was found by running the model with the rule as the
architecture states it. The final models contain the fix, and each case
becomes a top-level test.

.. list-table::
   :header-rows: 1

   * - case
     - trace
     - fix
     - test
   * - refill pool deadlock
     - Both queues spill a 2-cell packet (the maximum). Refill reserves,
       lands and commits the first cell of each. The refill pool (2 cells) is
       full, no queue can reserve the burst that holds its last cell, and
       neither H has a packet to launch. The verifier reports a deadlock
       after 30 rules.
     - landing loan of one maximum packet
     - refill_pool_deadlock
   * - header error during a spill turn
     - Queue 0 spills. Its first turn writes a partial block with one cell,
       and its second turn pops a one-cell packet that is not yet staged.
       The header read of the first block fails twice, so the segment ends,
       the queue DRAM count is cleared, the block allocated ahead is freed
       and T is spliced. The spill engine still holds the popped packet, so
       the queue DRAM counter no longer equals what is held (18 rules). The
       packet would next be staged with no block to take it and be lost.
     - end of the segment also ends the spill turn of that queue and drops
       its popped packet
     - header_read_error_mid_spill
   * - queue state read two cycles after a write
     - An ingress enqueue to the empty queue 0 is accepted at cycle 0 and a
       launch of queue 0 at cycle 2. The launch reads the state RAM in the
       cycle in which the enqueue writes it, gets the old data with H empty,
       and finds no packet to pop (4 cycles). The same happens to a spill pop
       two cycles after an enqueue to T, and to a launch two cycles after a
       splice.
     - bypass of the state written in the previous cycle
     - qm_same_queue_two_cycle_gap
   * - next slot read as it is written
     - Queue 0 holds three packets. A launch at cycle 4 reads the link of
       its new head in cycle 6 and writes it into the next slot in cycle 7,
       the cycle in which the next launch of the queue reads that slot. That
       launch gets the old data and takes a stale descriptor as its new head
       (9 cycles).
     - bypass of the next slot written in the previous cycle
     - qm_relaunch_three_deep
