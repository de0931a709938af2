Design review
=============

The architecture was reviewed before design work began, by working concrete
cases through it: operations meeting on the same state, full queues, errors and
resets in mid-operation, and a recomputation of its budgets. The interface
specification was later reviewed in the same way. The tables below keep every
failing case found, its severity, the fix or the reason for none, and the test
or run that covers it. Sections named in the fixes are those of the Shehnai-TM
interface specification. Each covering test is marked with the result of its
last run (``make test``, ``make synth``, ``make model``), or as not yet run
where the unit it needs is not built.

Architecture
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Unicast 64-byte traffic at 200 Gb/s needs 0.518 decisions and 0.518
       releases per cycle. Sharing one counter update slot, releases fall
       behind without bound, so occupancies read high, a queue under its
       guarantee drops and XON comes late.
     - high
     - Per-queue counters are split into a charge RAM written by decisions and
       a credit RAM written by releases. Pool and class counters are flops with
       separate charge and release inputs. Releases are visible within
       ``REL_LAT_MAX`` (Release visibility).
     - line_rate_64, line_rate_65, line_rate_66, line_rate_129,
       line_rate_1500, line_rate_9216, line_rate_mix, counters_64_65_66,
       release_latency (passed, without spill); spill_refill_mixed and
       spill_bandwidth compare the counters with the model while spill runs
       (passed); line_rate_64_spill (passed, 200.00 Gb/s), line_rate_65_spill
       and line_rate_66_spill (fail: 200.02 and 200.00 Gb/s with no drop, but
       the dequeue's assertion that packets start in launch order fires while
       spill runs, and at 65 bytes one block header entry is wrong)
   * - R2
     - A spilling queue closes while the spill engine holds a popped packet in
       a partly filled block and refill has committed every written block. T is
       spliced, and the staged packet is lost or delivered after T.
     - high
     - S includes everything taken from T. The partial block is written when
       the queue leaves ``SPILLING``, and S has drained only when nothing is
       unstaged, written or read (Queues and migration).
     - migration protocol model (``make model``, passed);
       partial_block_flush (passed at DRAM latencies of 40, 288 and 1,200
       cycles)
   * - R3
     - A class is made lossless while one of its lossy packets waits in T of
       another class's spilling queue. Its DRAM count is zero, so
       ``COMMIT_DONE`` rises, and the packet is then written to DRAM.
     - high
     - The spill pop checks the active mode of the packet's class and closes
       the queue when it is lossless. DRAM counts are charged at the pop (Spill,
       Commit).
     - lossy_to_lossless_commit (passed)
   * - R4
     - A lossless multicast packet with two copies charges headroom twice per
       physical cell, so at 100GbE the pause delay needs 590 cells against 486
       configured and lossless copies drop.
     - high
     - Class shared and headroom usage count physical cells, charged at the
       first admitted copy and released by the last copy (Counters).
     - mcast_lossless_incast (not yet run)
   * - R5
     - A header burst fails twice. The blocks after it cannot be reached, the
       segment never drains, T is never spliced, and a later commit waits for
       ever on the class DRAM counts.
     - high
     - After one retry the segment is abandoned and its resources are
       returned. ``DRAM_LOST`` stops ``COMMIT_DONE`` waiting on class DRAM
       counts until every queue's DRAM count is zero (Errors).
     - header_read_error (passed)
   * - R6
     - Refill writes each cell with its own bank choice, so both cells of a
       refilled pair can land in one single-port bank, and the dequeue then
       needs two reads of that bank in one cycle. The pair link cannot be
       written at landing either.
     - high
     - A refilled cell avoids the bank of its landed pair-mate. A pair in one
       bank is legal and is read in two cycles. Pair links are written at
       commit.
     - cell buffer unit tests one_bank_pairs and refill_mate (passed)
   * - R7
     - After a short incast, four 25 Gb/s queues at 24 Gb/s each never leave
       ``SPILLING``, so 96 Gb/s crosses DRAM twice, above its share, and lossy
       packets of queues that are not oversubscribed drop.
     - high
     - A spill-exit threshold on total occupancy closes the queue, and a
       re-spill before S drains continues the same segment (Migration
       transitions).
     - incast_then_steady at 18 Gb/s (passed) and at 24 Gb/s with seed 1
       (passed, also from start states 2 and 3 and with ``+DRAM_GBPS=225``)
       and seed 4 (fails: queue 0 holds 506 cells 300,000 cycles after the
       incast and closes 10,000 cycles later). No packet dropped in any run.
       At 24 Gb/s the four queues' steady traffic takes 98% of the DRAM
       model's peak in full blocks, so until a first queue exits the backlog
       drains only through the 2% left, and the time to that exit depends on
       the seed. The case also failed at first because the spill engine gave
       a spilling queue a turn for the rest of a packet split across blocks,
       which wrote a short block and turned any spare DRAM bandwidth into
       padding (Spill, fixed in the RTL)
   * - R8
     - Refill counted a block at its reservation, again at landing and again
       when DRAM counts moved on chip at commit, so an empty queue could sit at
       its threshold.
     - medium
     - One transition table, event by counter, for the design and the
       reference model. Refilled packets stay on the refill pool until they
       leave (Counter transitions).
     - counters_64_65_66 (passed, without refill); migration protocol model
       (passed); spill_refill_mixed (passed, with refill)
   * - R9
     - With headers pointing two blocks ahead one queue refills at about
       62 Gb/s at 500 ns DRAM latency, below the 100GbE port's rate.
     - high
     - Headers point four blocks ahead, about 124 Gb/s at 500 ns. A queue
       whose DRAM share is too small grows T on chip under its thresholds
       (Block format).
     - spill_100g_500ns, spill_25g_no_gap (passed)
   * - R10
     - The dequeue banks of a cycle are known only one cycle ahead, and a full
       three-of-32 write bank pick after that takes 2.2 to 2.6 ns against a
       1.739 ns period.
     - medium
     - Five candidate banks are picked a cycle early, and a late five-to-three
       select drops the banks being read.
     - ``make synth`` at the slow corner (passed by the layout estimate)
   * - R11
     - APB accesses from the first cycle after reset meet the table clear, and
       AXI responses or a partial ingress packet from before the reset can
       arrive after it.
     - medium
     - Flop registers answer from the first cycle after reset (reads with the
       wait states of APB) and RAM windows wait for ``INIT_DONE``.
       The DRAM controller and the forwarding pipeline are reset with the block
       (Reset and initialization).
     - reset_mid_traffic (passed)
   * - R12
     - The blocks allocated ahead for a segment leak when it drains.
     - medium
     - They are returned when S drains or is abandoned (DRAM blocks).
     - dram_pool_return, dram_pool_empty (passed)

Interface specification
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Partly landed jumbo packets of several queues fill the refill pool.
       None can reserve the bursts holding its last cells, nothing reaches H,
       and refill stops for good.
     - high
     - A landing reserve of one maximum packet with burst rounding is kept
       out of ordinary reservations and lent to one queue at a time when the
       pool is full (Refill).
     - migration protocol model (passed; the rule removed gives a deadlock);
       refill_pool_deadlock (passed)
   * - S2
     - A lossless class drains its shared cells while its headroom is still
       occupied, XON is sent, and the arrivals after it overflow the headroom.
     - high
     - Releases take a class's cells from headroom first, so shared usage
       falls only once the headroom is empty (Counter transitions).
     - admission unit test xon_after_headroom (passed)
   * - S3
     - A partial spill block was written only when the queue closed. A queue
       that stays ``SPILLING`` with no further arrivals keeps its last packets
       in that block for ever.
     - high
     - Every spill turn ends by writing its block, with a short header when it
       is not full, and a turn starts as soon as refill has no written block
       left (Spill).
     - partial_block_flush (passed)
   * - S4
     - In static mode admission checked only the queue limit, so the queues
       together could be admitted more cells than the buffer holds.
     - high
     - The pool check applies in both threshold modes, and firmware keeps the
       configured totals within 65,536 cells (Buffer budget).
     - admission unit test buffer_overcommit (passed)
   * - S5
     - The headroom formula counted bytes at 64 per cell. Packets of 65 bytes
       take two cells each, so the headroom ran out at 100GbE.
     - high
     - The formula is given in cells with the worst-case rounding of 85 wire
       bytes to two cells (Headroom).
     - admission unit test headroom_65b (passed; 592 cells needed and held,
       the byte formula's 483 cells drop a packet)
   * - S6
     - A spill write fails, and refill later parses whatever header the block
       held before, or the free list hands out blocks named by a failed ring
       write.
     - high
     - A BRESP error on a spilled block abandons its segment like an
       unrecoverable header. A failed ring write discards its indices and
       counts those blocks as lost (Errors).
     - bresp_stale_block (passed); ring_errors for the ring write and read
       (passed)

Implementation
--------------

The cases below were found while the main path was built and run at the top
level. They change the unit structure, so they were worked through in the same
way before the change was made.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The dequeue took a launch only for a port it did not already hold. With
       the queue manager's descriptor four cycles after the launch, one port
       received at most one packet every five cycles (0.2 per cycle), below the
       0.259 that 64-byte packets at 100 Gb/s need.
     - high
     - A port may hold both walking packets. The second issues no read until
       the first has issued its last, so the port still sees whole packets in
       order.
     - dequeue unit tests single and burst64 (passed)
   * - D2
     - Reservations and walks shared two slots, and a slot waited four cycles
       for its descriptor, so the dequeue took at most 0.4 packets per cycle
       (154.6 Gb/s at 64 bytes).
     - high
     - Launches reserve entries of an eight-entry descriptor queue, and the two
       walking slots take descriptors from it in launch order.
     - dequeue unit tests agg64 and agg129; line_rate_64 (passed)
   * - D3
     - The scheduler refilled a port's selection only after the queue
       manager's event, so port 4 launched about every five cycles and
       reached 75 Gb/s at 64 bytes.
     - high
     - Each port keeps a hold and a look-ahead, a new search starts while the
       previous one finishes, and events join the search in their own cycle.
     - line_rate_64, line_rate_65, line_rate_66 (passed); scheduler unit test
       port_rate4 (passed)
   * - M1
     - A header read fails twice while the spill engine holds a popped packet
       of the same queue. The segment ends and T is spliced, and the popped
       packet is left behind with the queue's DRAM count wrong.
     - high
     - Ending a segment also ends the queue's spill turn and drops its popped
       packet, counted with the segment (Protocol rules from the models).
     - migration protocol model (passed); header_read_error_mid_spill
       (passed)
   * - M2
     - An enqueue to an empty queue and a launch of that queue two cycles
       later: the launch reads the state RAM in the cycle the enqueue writes
       it and finds H empty.
     - high
     - Every state read sees the writes of the two cycles before it.
     - queue manager pipeline model (passed); queue manager unit test
       same_queue (passed); line_rate_64 (passed); spill_refill_mixed and
       respill_during_refill for refill appends into an empty H (passed)

Multicast
---------

The cases below were found when the multicast plan was reviewed in the same
way, before replication was built.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - A pool carries only lossless class k, which sends 7-copy multicast to
       paused egress classes. The pool is charged per copy while S_k counts
       physical cells, so the pool fills before S_k reaches ``ICLASS_XOFF``.
       XOFF never rises, the copies go to headroom, and lossless copies drop
       when it runs out.
     - high
     - Firmware rule: a pool that carries a lossless class carries no lossy
       class, and the sum over its lossless classes of
       (``ICLASS_XOFF`` + 144) x c must not exceed its ``POOL_SIZE``, with c
       the largest group that carries their traffic (Firmware rules).
     - incast_lossless_mcast7 (passed)
   * - X2
     - A segment is abandoned by a BRESP error on an earlier block while the
       spill engine holds a popped 144-cell multicast copy partly staged, and
       the other copy is on a ``NORMAL`` queue. The plan did not say what
       becomes of the cells that were never staged. If they keep the dropped
       copy's reference they are never freed, and if they lose both
       references the other copy reads freed cells.
     - high
     - The popped packet is dropped with the segment. Its cells that were not
       yet staged are still read by the spill engine and discarded, so each
       drops one reference, and a cell shared with another copy stays with
       that copy (Errors).
     - spill_abandon_mcast (passed)
   * - X3
     - A multicast packet holds the decision slot for c + ``MCAST_DEC_OFFSET``
       cycles, so 64-byte multicast to groups of one or two queues does not
       reach 200 Gb/s.
     - medium
     - The group-table read and the pick of the first entry overlap the
       decisions of the packet ahead, so a packet of c copies takes c slots and
       a mix is sustained when its unicast packets plus c per multicast packet
       stay at or below one per cycle (Decision cycles, Multicast).
     - mcast_slot_budget, mcast_rate
   * - X4
     - Every copy takes a descriptor while H_k counts physical cells, so the
       descriptors can run out while headroom remains, and lossless copies
       are dropped by rule 1.
     - medium
     - Firmware rule: when lossless classes carry multicast, the buffer budget
       must also hold with each ``HEADROOM`` counted c times (Firmware rules).
     - desc_exhaust_mcast (passed)
   * - X5
     - The copies-left table has one write port, so the initial write of a
       new packet can meet the decrement write-back of another packet.
     - medium
     - Sets and count-downs write separate tables, so neither waits
       (Multicast copy counts, N1).
     - copies-left unit test set_busy (seeds 1 and 2, passed);
       mcast_slot_budget, incast_lossless_mcast7, desc_exhaust_mcast and
       spill_abandon_mcast (passed)

Scheduler and egress
--------------------

The cases below were found when the egress window, the strict-port rule and the
queue modes taken at a commit were reviewed in the same way, before their RTL
was written. E7 was found later by a failing top-level run, and E8 by a failing
unit test.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A commit moves queue 999 from class 0 (port 0) to class 32 (port 4). The
       queue-to-class map is rebuilt by a sweep of eight queues per cycle, so
       for about 126 cycles class 0 can still launch queue 999 on port 0,
       against the active configuration.
     - high
     - The swept map is removed. The class searched in a cycle builds its range
       mask from its own registered ``QBASE`` and ``QCOUNT``, and the class of an
       event's queue is found by range compares, so ranges change at the commit
       (Commit and the scheduler).
     - every scheduler unit test and top-level test uses the range
       decode (passed); no test moves a range at a commit in traffic
   * - E2
     - A strict port with one queue of 64-byte packets launches every three
       cycles and its own packets keep four beats in the window. A pass rule of
       fewer than four beats in the window then lets the weighted ports launch
       about once in ten cycles against the 0.259 per cycle they need.
     - medium
     - The pass test counts the passing packet: one packet of a lower port may
       pass per wait when the window holds at most ``EG_PASS_BEATS`` (8) beats
       with it (Port level).
     - scheduler unit test strict_throttle, which checks the pass rule
       at every lower launch (passed), and the assertion
       a_strict_port_first in every run
   * - E3
     - The strict-port bound was given from the cycle the port becomes
       eligible, which cannot be seen at the ports, and while the port waits
       for a slow queue-level selection lower packets could pass without limit.
     - medium
     - The bound counts from the first cycle of a span in which the strict port
       stays pending, and at most one lower packet passes per wait, so at most
       ``EG_WINDOW_BEATS`` + 71 + ``EG_PASS_BEATS`` beats of lower ports precede
       its packet (Port level).
     - scheduler unit tests strict_throttle and strict_port_busy
       (passed); top-level strict_priority_port is written from the
       bound
   * - E4
     - A shaped weighted port with bursts of one window and one packet loses
       tokens at its caps while the other ports send their quanta, and runs 15%
       below its rate.
     - medium
     - The burst a shaped weighted port or class needs for 1% is stated
       (Shapers).
     - scheduler unit test shaper_throttle, port PIR held within 1% with
       bursts sized by the rule (passed)
   * - E5
     - Deficits across a commit: a quantum owed to a passed-over queue is added
       from the new ``QUANTUM``, a cached quantum keeps the old one, and a queue
       made strict loses its deficit when it empties.
     - medium
     - Stated as the allowed departures from kept deficits (Commit and the
       scheduler).
     - scheduler unit test mode_flip, which checks every queue-level
       choice against the specification's loop across commits that flip
       STRICT (passed)
   * - E6
     - A packet caught from the dequeue event could be launched without the
       window, credit, shaper and gap checks of the port level.
     - low
     - A catch launches only when its port is eligible in every respect, and an
       assertion checks that the window has room before every launch.
     - assertions a_launch_window and a_catch_alone in every scheduler
       and top-level run
   * - E7
     - 64-byte copies to groups of one put one queue on port 4 at 100 Gb/s,
       which needs a launch every 3.86 cycles. The queue's next packet is known
       only from its dequeue event three cycles after each launch, and the
       catch was refused whenever any other port held an eligible selection.
       That was so in 4,816 of the 5,052 event cycles of a 20,000-cycle window,
       and in 2,875 of them nothing was launched, because the round was waiting
       for port 4 itself. Port 4 relaunched every four cycles and reached
       97.62 Gb/s.
     - high
     - A catch is taken in a cycle in which the search launches nothing and
       changes no deficit, when its port's deficit covers the packet, in the
       place of the blocked port the round waits for (Deficit round robin). The
       pointer moves to the caught port only when no weighted port is ahead of
       it.
     - mcast_rate (passed, 200.00 Gb/s with groups of one); scheduler unit
       test relaunch_busy (passed, 0.312 launches per cycle on port 4, and
       0.249 with the refused catch); the assertion a_catch_at_pointer, which
       fired in relaunch_busy and mcast_rate on a copy of the RTL that again
       refuses the catch while any port is eligible
   * - E8
     - A queue-level selection can be under way when a commit flips
       ``STRICT``. At seed 3 of the scheduler's mode_flip test, class 16 had
       passed over queue 17 (deficit 3,422 bytes, head 7,181) in the commit
       cycle, which added its quantum and moved the pointer to queue 18. After
       the next commit made queue 17 weighted again, queue 18 was selected
       from the pointer. The testbench's loop ran each selection only at the
       launch, so it never made the step that the dropped selection had kept,
       and it expected queue 17.
     - low
     - None in the design, which keeps the steps made up to the commit cycle
       as Commit and the scheduler states. That rule now says that a
       selection may have made any number of its steps by the commit. The
       testbench runs the old-mode loop of every searching class at each
       commit and accepts, at the class's first weighted launch after it,
       the outcome of any number of those steps.
     - scheduler unit test mode_flip, seeds 1 to 12 (passed; seeds 3, 6 and 9
       need the steps kept from before a commit). On a copy of the RTL that
       lets a visit started before the commit finish after it, seeds 1 and 5
       of the six run fail

Scheduler at full size
----------------------

The scheduler's pipeline at 1,024 queues (registered credit returns, per-port
credit fits, shaper charge registers, the registered enqueue event and the
deferred bitmap writes of the dequeue event) was reviewed from its written plan
and the specification, before its RTL was written. The reviewer read no RTL
and ran nothing.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Port 2 shaped at 8 Gb/s with two classes of 2,000-byte packets. With
       the charge a cycle late, the look-ahead is granted in the cycle after a
       launch on buckets without that launch's charge, so the port launches in
       pairs and a 200,000-cycle window holds 1.15% over the rate.
     - medium
     - A port with its shaper enabled is not granted in the second cycle after
       a launch either, and keeps its place in the round, so every grant sees
       the last charge (Port level, Shapers). The extra packet of the plan is
       gone.
     - scheduler unit test shaper_lat (64-byte packets, port 4 at 14 bytes per
       cycle), which checks every launch against the buckets of the
       specification (passed, seed 1)
   * - S2
     - A commit lowers a port's rates while its PIR bucket is just below 0. If
       the charge stage's integer part came from the rate of the cycle before,
       the first update after the commit would mix old and new rates.
     - medium
     - The charge stage forms its terms in every cycle from the same
       configuration inputs as the registered fraction and cap, so the rate
       and burst change together (Registered credits, fits and charges).
     - scheduler unit test shaper_commit, a commit that lowers the rates in
       traffic, checked against the buckets of the specification (passed,
       seed 1)
   * - S3
     - The compare of the port deficit with the held packet and the held
       class's pause and PIR terms stay at the head of the port search, so
       removing the credit compare may gain little on the path from
       ``u_class.hold_bytes_r`` to ``out_qid_r``.
     - medium
     - The drop reads a one-hot copy of the held class. The deficit compare is
       not moved, and the path is judged by the scheduler's layout.
     - ``make pnr PNR_UNITS=sched``, its worst paths read: the worst paths of
       the layout are the class shapers' cap limits formed from their
       configuration inputs (-124.1 ps), and ``make synth`` misses by 1 ps from
       the launch valid flag through the port search to
       ``u_sched.launch_qid_r``, so the fault is open
   * - S4
     - Strict port 0 holds a 4-beat packet with 3 credits, and a return comes
       in t. The plan did not say whether its pending state in t + 1 counts
       that return, so a 72-beat packet of a lower port could pass it.
     - low
     - Port level states that eligibility and the pending state of a launch in
       t read the counter with returns up to t - ``CREDIT_LAT``.
     - scheduler unit test credit_lat, which checks every launch against that
       counter and that launches follow a return by exactly ``CREDIT_LAT``
       (passed, seed 1); the pending case itself has no directed test
   * - S5
     - A charge applied after one more cap loses up to one cycle of rate per
       launch near the cap, so the burst rule for a shaped weighted port is
       short.
     - low
     - The rule asks for two more cycles of rate (Shapers).
     - wording only, no test
   * - S6
     - The debt floor of the buckets (no charge past 2^24 bytes of debt) was
       not in the specification, and a CIR bucket held in the second pass
       reaches it after about 788,000 cycles.
     - low
     - Shapers states the floor. The floor was in the RTL before this change.
     - no test; the reference model does not hold the floor
   * - S7
     - The README still listed the scheduler as laid out at 256 queues.
     - low
     - The scheduler is removed from the list of reduced layouts.
     - README

Spill pop pipeline
------------------

The cases below were found when the plan to pipeline the spill engine's pops
was reviewed in the same way, before the change was built.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - One queue receives 100 Gb/s of 65-byte packets, 0.511 cells per cycle.
       With pops three cycles apart, a walk of three cycles per packet and
       about 25 cycles per block for the turn, a block of 31 cells takes
       about 72 cycles, 0.43 cells per cycle, so T grows without bound.
     - high
     - The walk takes the next packet in the cycle of the last read of the
       one before, and appends to T no longer keep a turn from its load and
       store. Pops stay three cycles apart and each block still costs about
       22 cycles more, so one queue of 65-byte packets is spilled at 0.447
       cells per cycle, short of its arrival rate. A turn now continues into
       the next block of its queue, so a block costs about ten cycles of
       staging instead (Spill, and Spill turns across blocks below).
     - spill stream 5 +CELLS=2 +LAST=1 (passed, 0.629 of 0.512 cells per
       cycle); spill stream 3 +CELLS=1 and split_tail (passed);
       spill_100g_staging seeds 2 and 3 (passed, T rose by 22 and 15 cells)
   * - P2
     - A spilled queue that is also launched at 100 Gb/s finds every pop
       refused in the cycles of its own launches and the two after them, so
       at most 0.224 pops per cycle remain against 0.259 arrivals. The
       specification and the connection table stated the rule two ways.
     - high
     - A pop may follow a launch of its queue by one or two cycles, as a
       launch already may follow a pop, with the dequeue side's own
       bypasses, and the queue manager's ready follows the pops of the queue
       only. The rule is stated once (Spill). A queue launched while it
       spills is still popped at most once between two of its launches.
     - qm mig_random, mig_same_queue (seeds 1 and 2, passed, with the meets
       of a pop one and two cycles after a launch); queue manager pipeline
       model (passed, ``make model``)
   * - P3
     - Launch cycles of other queues refuse pops. At 0.259 launches per
       cycle a turn of one-cell packets loses about 11 cycles and falls to
       about 0.24 cells per cycle.
     - high
     - Every pop still needs a cycle without a launch, and the rate with
       launches is stated as lower (Spill). The continuation of a turn across
       blocks makes up the loss at this share of launches.
     - spill stream 6 +CELLS=1 +SPREADY=74 (passed, 0.293 of 0.259 cells
       per cycle)
   * - P4
     - A pop held across an abandon is accepted after it and takes a packet
       that was still in T, so the abandon drops one packet more than those
       popped and unstaged at the failure.
     - medium
     - The engine drives a stop flag beside the held request, set while the
       segment is abandoned or the queue leaves ``SPILLING``, and a pop
       accepted with it set takes nothing (Spill, Errors).
     - spill abort_held (seeds 1 and 2, passed); qm mig_random (stopped
       pops, passed); header_read_error in the simulator and the coverage
       build (passed)

DRAM write errors
-----------------

The cases below were found when two runs that failed only in the coverage build
were traced. Both failures came from the random numbers of that build, not from
its random start state, because each run failed the same way with every
Verilator start state tried, all-zero included.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A block handed to the spill writer in the cycle after a failing write
       response of its queue, or while the queue waited for its abandon, was
       not marked stale. It was reported written past the failed block, so
       refill could read the segment beyond the lost block.
     - high
     - The writer matches the failing queue for one more cycle and takes the
       queue's abandon flag at hand-off (Errors).
     - spill abort_held 37 (passed; before the fix a block was reported
       written with three of its four responses); random_mix 1 in the
       coverage build (passed; before the fix block 147 of queue 264 was
       written 8 cycles after the failing response)
   * - B2
     - A stale block whose first burst had not been issued was still written
       after the failing response.
     - medium
     - The writer skips such a block: no burst is issued, its staging buffer
       is released and it is counted lost with the segment (Errors).
     - spill bresp_error 27 and abort_held 7 (passed; before the fix a first
       burst was shown 3 cycles after the failing response)
   * - B3
     - An abandon is taken only when the spill turn engine is idle with no
       grant kept for the next turn, so turns of other queues can hold it
       off. In spill bresp_error seed 1 under Verilator it waited 860 cycles,
       in which the queue popped nothing and its blocks stayed allocated.
     - medium
     - Fixed with W2 below: a picked abandon goes ahead of a kept grant when a
       turn is stored. Refill no longer waits for the abandon, because the
       queue of the failed write reaches it three cycles after the response
       (W1).
     - spill bresp_error and abort_held (the wait from a failed write to its
       abandon is bounded by turns and checked, see W2)
   * - B4
     - The spill unit testbench ended a run while an abandon still read the
       cells of its dropped packets, before the blocks allocated ahead were
       returned and the failed block was counted lost (testbench).
     - low
     - The drain waits for 200 cycles in which the engine shows no activity,
       and the end checks count every block and admitted cell (Spill unit
       accounting in the test plan).
     - spill bresp_error 1 in the coverage build (passed)
   * - B5
     - The spill unit testbench's refill model read a block of a segment
       after its failing write response, so the block was both freed and
       counted lost (testbench).
     - low
     - The model reads no block of a segment after its failing response
       (Errors).
     - spill bresp_error 39 (passed)

Refill reads after a failing write
----------------------------------

The cases below were found when the plan to withdraw a queue's refill reads at
a failing spill write was reviewed in the same way, before the change was built.
W1 is the failure that the plan set out to close.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A spill write of queue q fails while a refill read of q waits behind a
       read that is on the bus. Only the spill engine knows the queue of a
       write, and refill withdrew q's reads only when the abandon arrived,
       which waits for the spill turn in progress. The waiting read was
       presented two or more cycles after the failing response, and its data
       was discarded.
     - medium
     - The spill engine sends the queue of the first failed write of a live
       segment to refill three cycles after the response, and refill cancels
       the queue's reads as for a header read that failed twice. The arbiter
       shows no refill read for the first time in those three cycles
       (Errors). Holding every refill read until the abandon was rejected,
       because a ring read queued behind a held refill read stops the block
       manager's allocation, so a turn waiting for a block never ends and the
       abandon is never taken.
     - dram_arb bresp_hold (seeds 1 and 2, failed before the change, passed
       after it); refill write_error (seeds 1 and 2, passed); spill
       bresp_error (seeds 1 and 2, passed, with the queue sent two cycles
       after each failing response); random_mix 4, bresp_stale_block,
       spill_abandon_mcast (passed)
   * - W2
     - From the withdrawal until the spill engine takes the abandon, q still
       takes refill grants. Each burst it issues is cancelled but holds its
       tag and reserved cells until the abandon's flush. The turn engine took
       an abandon only when idle with no kept grant, so with other queues
       spilling the abandon could wait without bound. With
       ``REFILL_POOL_SIZE`` 288, q's 16 bursts hold about 127 of the 128
       ordinary cells and refill of every queue stops.
     - high
     - A withdrawn queue asks for no grant. A picked abandon goes ahead of a
       kept grant when a turn is stored, so it waits behind at most one turn,
       and one more for each abandon taken before it. This also bounds the
       wait after a header read that failed twice.
     - refill write_error (no work bit of q after its failed write, seeds 1
       and 2, passed); spill bresp_error and abort_held (seeds 1 and 2,
       passed, at most 3 turns and 327 cycles from a failed write to its
       abandon, checked against 4 turns and 2 more per abandon of another
       queue; with the change removed from a copy of the design, bresp_error
       seed 1 fails with 61 turns and 4,923 cycles); bresp_refill_window seeds
       1 to 7 (passed, failing writes with refill reads in flight under a
       three-queue spill load with the minimum refill pool).
   * - W3
     - The refill free port to the cell buffer takes the abandon walk's
       frees ahead of flushed landings and cells past COUNT, and chose again
       every cycle. A landing of a withdrawn read is flushed after the walk's
       quiet wait, so its free can be shown while the walk reads its next
       landed cell. When the buffer did not take it, the walk's free replaced
       it in the next cycle (and the walk's link wait hid it). In
       bresp_refill_window seed 2 the cell buffer's hold assertion failed at
       cycle 30,971, 88 cycles after a failed write of queue 0 with six of its
       reads in flight.
     - medium
     - A free shown and not taken keeps the port until it is taken, and the
       walk advances only on a free of its own. An assertion in refill checks
       the port's hold.
     - bresp_refill_window 2 (failed before the change, passed after it);
       refill abandon_mid_flight 3 +READY=15 and abandon_withdraw 1
       +READY=15, with the testbench's new hold checks on the free, append
       and link ports (each failed before the change, passed after it)
   * - W4
     - A refill append was shown only while no link waited in the commit
       stage, so that a packet's links go out ahead of it. A link of a later
       packet queued behind a shown append that the queue manager had not
       taken pulled the append down. This does not depend on a failed write
       (bresp_refill_window seed 3 failed at cycle 27,702, long after the
       abandon of queue 64), and the unit testbench had no check of it.
     - medium
     - An append once shown stays up until it is taken. Its own links were
       out when it was first shown. An assertion in the commit stage checks
       the hold.
     - bresp_refill_window 3 (failed before the change, passed after it);
       refill write_error 1 and header_abandon 1 with the testbench's hold
       checks (failed before the change, passed after it)

Spill turns across blocks
-------------------------

The cases below were found when the plan to continue a spill turn into the
next block of its queue was reviewed in the same way, before the change was
built, and while it was first run.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Pops raised before a continued block ends are answered in the
       hand-off, store or open cycles, where the turn's counts restart and
       the claimed cells are reloaded. An answer lost there leaves T in the
       state RAM high for good, and claimed cells short, so a later pop's
       room can exceed the blocks allocated and a popped cell is left with
       no block once the pool is empty.
     - high
     - At the store the counts restart with the answer of that cycle, and the
       next block opens with the claimed cells, that cycle's answer included,
       less the cells already staged. Assertions check the carried cells
       against the unstaged ones when no pop is in flight, that no block
       opens without a ring block for popped cells, and that no turn ends
       with a pop in flight. A lossless refusal that arrives after the block
       end closes the queue.
     - spill stream 3, 5, 6 and 7, cont_corner 1 and 2 (passed; in the
       coverage build cont_corner 1 and 2 reach the lossless refusal after a
       block end twice)
   * - C2
     - The continuation request stays up after its grant, so the arbiter
       grants the queue again for the same block and charges it twice.
     - medium
     - The request falls once a continuation is held, and a grant of the
       turn's queue is taken only while none is held. The engine shows no
       spill work while it holds any grant (DRAM arbitration). A queue gets
       one block per arbiter visit, as before.
     - the spill testbench's check that a used grant had work, in every
       spill unit run (passed)
   * - C3
     - A bound of T that restarts with the turn's counts at each store
       overstates T after the first continuation, so a turn asks for a
       further block that T cannot fill.
     - medium
     - The bound is its own register, loaded with the state and lowered by
       every taken pop, and never restarted within the turn. An assertion
       checks it against T at every store of the turn.
     - every spill unit run (passed)
   * - C4
     - The specification still said that a turn fills at most one block,
       that pops stop at a full block and that every block costs about 22
       cycles.
     - medium
     - Spill and DRAM arbitration state the continuation, its work condition,
       the two-block claim and the rates per packet and per cell.
     - spill stream 3, 5 and 7 (passed, the figures of Spill)
   * - C5
     - A queue that closes and is re-spilled while a continued block stages
       the packets already popped would resume pops in that block, which the
       specification writes at once as a short block.
     - low
     - A turn that sees its queue leave ``SPILLING`` pops no more, also in a
       continued block, and asks for no further continuation (Spill).
     - spill cont_corner 1 and 2, lossless_head (passed)
   * - C6
     - A refill commit of a written block that reaches the spill engine
       within a few cycles after an abandon has read the queue's state is
       counted in ``DRAM_LOST_BLOCKS`` although refill returns the block.
       Seen in spill cont_corner seed 1 (18 blocks counted lost, 17 held),
       where the commit came two cycles after the abandon's read. The case
       does not depend on the continuation.
     - medium
     - Commits of the queue that arrive from the cycle the abandon's read is
       accepted until its blocks are freed are taken off the count (Errors).
       Assertions check that every such commit finds a written block
       counted.
     - spill cont_corner 1 (failed before the fix, passes), bresp_error,
       abort_held (passed)
   * - C7
     - A picked abandon goes ahead of a kept grant only when a turn ends (W2),
       and a continued turn does not end at its block's store, so a queue
       spilling long runs of short packets could keep taking continuations
       and hold another queue's abandon for many blocks while refill holds
       that queue's reads.
     - medium
     - A turn neither asks for nor takes a continuation while an abandon
       waits, so the wait grows by at most the one block of a continuation
       granted before the abandon was picked.
     - spill bresp_error and abort_held (turns from a failed write to its
       abandon checked)
   * - C8
     - The specification bounded the issue of a late first burst of an
       abandoned segment only as a few cycles after the failing response, so
       no check could tell a late hold of the segment's blocks.
     - medium
     - Errors gives the bound as a place among the spill bursts presented
       after the response (at most the fourth), derived from the spill
       engine's response path and the arbiter's address buffer. No bound in
       cycles is given, since it does not exist while ``AWREADY`` or
       ``WREADY`` can be low.
     - bresp_bound_place reaches place 4 at seeds 1 and 3 on the testbench
       that checks the place; a deliberate test bug that holds the blocks a
       cycle late was not caught there (see the test plan)

Cell buffer read register
-------------------------

The cases below were found when the plan to hold the dequeue read in a
register at the cell buffer's input, to form every cell buffer ready from
registers and to drive the egress stream from registers was reviewed in the
same way, before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - With the link returned with the data three cycles after its read, one
       port's run of 129-byte packets takes four cycles per packet (143.75
       Mpps). Ports 0 to 3 at 25 Gb/s and port 4 at 100 Gb/s with port quanta
       of 2,048 and 8,192 bytes, all backlogged after ``i_eg_tready`` was low,
       launch long runs of port 4, and the stream falls to about 176 Gb/s.
     - high
     - The link leaves the link RAM in the cycle after the read executes and
       goes out through the bank select without a register, two cycles after
       the read was accepted (``CB_LINK_LAT``), while data and tag keep three.
       A packet reads once every two cycles again, n beats every 2n - 1
       cycles (Egress stream).
     - deq hol129 (0.333 packets per cycle) and hol257 (0.199) with one port
       back to back, and stream (0.966 beats per cycle), all passed;
       line_rate_129 and line_rate_mix passed. The top-level case above
       with throttling and unequal port quanta is not in the regression
   * - K2
     - A single survivor is counted as one survivor whether its bank holds one
       free row or two, so an ingress pair can be taken into a bank with one
       row. A candidate picked before a pop of the last cycle can also have
       run dry.
     - high
     - A candidate survives only while its bank's free FIFO shows a head row
       after the pops of the last cycle, and a one-bank pair also needs the
       second row (Cell buffer). Both are read from the free FIFOs' registers.
     - cellbuf one_bank_last_row 1 and 2, one_bank_pairs 1 and 2 and
       full_buffer at every size (passed)
   * - K3
     - The ready table left out the cycle after a one-bank ingress pair, so a
       refill cell could be written into the pair's bank beside its second
       cell.
     - medium
     - Both write readies are low in that cycle, the spill read of the bank
       yields, and the pair is taken only with no count write-back due then
       (the first row of the write-ready table).
     - cellbuf one_bank_last_row and one_bank_pairs with the per-bank access
       assertions (passed)
   * - K4
     - The plan did not say what the refill free, spill read and commit link
       readies are formed from, and a free ready that looks at the free's own
       bank would be a path from input to output.
     - medium
     - Each of them is a one-entry register, whose ready is its empty flag or
       its own departure, formed from registered state. Every ready is listed
       with its registers (Cell buffer).
     - ``make pnr PNR_UNITS="cellbuf deq"`` passes for the cell buffer, with
       the worst path of every group, paths between ports among them; a
       search of the routed netlist for a combinational path from an input
       to an output, with registers and RAM macros as cuts (a yosys selection
       run by hand, no make target), found none
   * - K5
     - ``o_eg_tvalid`` is a register ANDed with ``i_rst_n``, a path from input to
       output that synthesis of the unplaced netlist leaves untimed.
     - low
     - Named as the one exception in Egress stream and Dequeue, timed by the
       layout.
     - ``make pnr PNR_UNITS="cellbuf deq"`` passes for the dequeue; the same
       search of its routed netlist finds ``o_eg_tvalid`` as the one egress
       output reached from an input, besides the read request to the cell
       buffer; deq unit tests check that no other egress output moves with
       an input within a cycle (passed)
   * - K6
     - The strict-port rule said the lower beats ahead of a waking strict port
       leave within a multiple of their number of cycles, which leaves out
       the launch latency of the last of them.
     - low
     - The time sentence is replaced by the launch bounds (Port level). The
       bound stays in beats.
     - strict_priority_port, seeds 1 to 3 (passed, at most 65 lower beats
       ahead of a waking strict packet against 95)
   * - K7
     - After ``i_eg_tready`` was low, beats leave the skid store in read order,
       so a beat of the later packet can leave ahead of one of the earlier
       packet, against the rule that the earlier packet takes every beat it
       has ready. This was so before this change.
     - low
     - The rule now says that the earlier packet reads first and that beats
       are sent in read order (Egress stream).
     - dwrr_shares_port and strict_priority_port, seeds 1 to 3, under
       throttling (passed)

APB read wait states
--------------------

The cases below were found when the plan to give reads of flop registers two
wait states, and the new ``BUF_STALL_CNT``, were reviewed in the same way,
before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A reset that cuts a transfer leaves the requester in its access phase
       while the slave waits in ``ACC_IDLE`` for a setup phase, so
       ``o_apb_pready`` never rises. A flop read is now open for four cycles,
       so a reset under polling firmware lands in one most of the time.
     - medium
     - The APB requester is reset with the block and drops a transfer that a
       reset cuts (Reset and initialization). An answer with PSLVERR to an
       access phase with no setup was not taken, because it would add a
       PSLVERR case to the specification.
     - regs reset_mid, with a flop read cut in each of its four cycles
       (passed)
   * - A2
     - ``BUF_STALL_CNT`` counts while the configured totals meet the buffer
       budget. A launch releases the pool charge while the packet's cells
       stay in the buffer until the dequeue reads them, up to 174 cells of
       the egress window, so ingress can wait for cells with the rule met.
     - medium
     - The buffer budget keeps 174 cells for the egress window, a change made
       with the spill read releases. The register is defined by what it
       counts and promises no value.
     - regs buf_stall (passed, the count); no top-level test was run for the
       case
   * - A3
     - A read answered with PSLVERR after a flop read could show the earlier
       read's data if ``prdata_r`` were loaded only in ``ACC_FLOP_MERGE``.
     - low
     - ``prdata_r`` is cleared in the setup cycle of every transfer (APB,
       Registers in the microarchitecture). The unit testbench now checks
       that every read answered with PSLVERR returns 0.
     - regs wait_states, ro_unmapped and random (passed)
   * - A4
     - ``BUF_STALL_CNT`` counts a one-cell write held by a bank conflict while
       one cell is free, and its cycle was given by internal signals only.
     - low
     - No change to the condition, which is the one asked for (a write waits
       while fewer than two cells are free). The register row now names
       ``FREE_CELLS`` and the one-cycle delay.
     - regs buf_stall (passed)
   * - A5
     - Unmapped words inside 0x10000 to 0x4FFFF were both RAM-window accesses,
       held until ``INIT_DONE``, and unmapped accesses answered at once, and
       the RAM-window row gave no exact figure.
     - low
     - RAM windows are the mapped table words. Unmapped words answer in
       s + 1 with PSLVERR in every state. ``QCFG`` and ``MCAST`` complete in
       h + 3 and ``QSTAT`` and ``STATS`` in h + 3 to h + 16 (APB).
     - regs wait_states (unmapped words before ``INIT_DONE`` and during the
       refresh, exact QCFG and MCAST timing), commit_busy_windows (passed)
   * - A6
     - The test plan (port rules, reset tests) and R11 still gave flop
       registers no wait state.
     - low
     - Both are updated to the APB table.
     - the top-level testbench, once it follows the APB table (not yet run)

Spill read releases
-------------------

A spilled copy stays charged to its queue and to its minimum or pool until the
spill engine reads its cells, with one read release per block (Spill reads).
The plan was reviewed by working cases through it before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A block whose staging ends after a failing write response of an
       earlier block of its queue (continued turn) is handed off but never
       written. The text made a block's event at its write and put the cells
       of a block never written into the abandon's event, so such a block was
       released twice, up to 248 cells of pool per abandon.
     - high
     - A block's event is made before the hand-off, whether or not the block
       is written. The abandon's events carry only cells read and not handed
       off, in up to two events (the aborted turn's and the abandon's own).
     - spill unit tests, which compare every read release with the cells read
       since the one before and require each block's release before its
       first write address (bresp_error, abort_held, cont_corner, passed);
       bresp_refill_window and bresp_late_block 1 to 3 (passed)
   * - B2
     - The abandon's events were bounded by the cycle in which the abandon
       sets ``STATUS.DRAM_LOST``, which an abandon does not change while the
       flag is already set, so a model has no cycle that closes the window.
       No gap was given between the take and the flag.
     - medium
     - The bound names the set of both ``STATUS.DRAM_LOST`` and
       ``IRQ_STATUS.DRAM_LOST`` by each abandon, which a testbench that clears
       ``IRQ_STATUS.DRAM_LOST`` sees on ``o_irq``, and the flag comes at least
       two cycles after admission takes the last event. A model that does
       not clear the bit still has no end to the window; no register that
       counts abandons was added.
     - spill unit tests bresp_error and abort_held (passed; no read release
       owed when the abandon is reported)
   * - B3
     - The budget omitted launched cells that the dequeue has not read. With
       ``i_eg_tready`` low, the egress window holds 87 beats (174 cells)
       released at their launch, so a configuration that meets the rule
       exactly runs out of cells.
     - high
     - The rule holds back 174 cells, 2 x (``EG_WINDOW_BEATS`` + 71), for the
       egress window (Buffer budget).
     - spill_held_budget 1 and 2 (passed, totals at 65,362 with 64 spilling
       queues held, ``BUF_STALL_CNT`` 0; seed 3 ends in a refill hang, see the
       known issues), and budget_egress_hold 1 to 3 with ``i_eg_tready`` held
       low (``BUF_STALL_CNT`` 0, but the test fails on ingress refused with
       free cells left, see the known issues)
   * - B4
     - Counters said the class is released by the last copy to leave the
       on-chip buffer, which a popped copy now does only when read, while the
       transition table releases it at the launch or pop of the last copy.
     - low
     - Counters names the last copy to be launched or popped.
     - admission class_release and spill_pop (passed, the class leaves at the
       pop)
   * - B5
     - The ready of refill events and corrections was still given as low
       only with a launch release, which would let a read release and a
       refill event share the credit slot.
     - low
     - Their ready is low with a launch or a read release, and an assertion
       allows one credit change per cycle.
     - admission random, migration and migration_errors (passed)

Commit timing and reset outputs
-------------------------------

Two faults were seen at the ports: outputs still high in the first cycle of a
reset, and a decision in the completing cycle of a COMMIT that took the new
flop fields with the old per-queue table. The plan to mend them was reviewed by
working cases through it before the RTL was written, and the cases found while
its tests were written are kept here as well.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - ``o_pfc_xoff``, ``o_irq`` and ``o_apb_pready`` came straight from flops
       that a synchronous reset clears only at the end of the first reset
       cycle. With a lossless class past XOFF and an enabled cause pending,
       both stayed high in that cycle, and an APB access whose completing
       cycle fell there completed inside reset.
     - medium
     - The three outputs and ``o_apb_pslverr`` are ANDed with ``i_rst_n``
       (Ports, Interrupt). Every other output was checked: the stream and
       AXI handshakes were already gated and the payloads need no gate.
     - regs reset_outputs 1 and 2 and the reset check of every regs test,
       top reset_xoff 1 (passed; both failed before the change in the first
       reset cycle)
   * - G2
     - Admission read the per-queue table for the decision of cycle t in t,
       and the lossless bit, pool, ``POOL_SIZE``, class thresholds, WRED
       profile, ``DESC_RESERVE``, ``SPILL_EN``, ``DYN_THRESH`` and
       ``ECN_MODE`` in t + 1. A COMMIT completing in t gave that decision the
       new flop fields and the old queue fields.
     - medium
     - The flop fields are registered in the decision cycle with the table
       read (Admission in the microarchitecture). An assertion compares them
       with the active configuration of that cycle.
     - admission commit_cycle 1 and 2, every field in both directions with
       decisions in t - 1, t and t + 1 (passed; failed before the change at
       the decision in t for every field)
   * - G3
     - The exit check of the spill engine read ``SPILL_EN`` and
       ``SPILL_EXIT`` of the queue in cycle r and ``GLOBAL_CFG.SPILL_EN`` in
       r + 2. A COMMIT completing in r or r + 1 could keep a queue spilling
       that both configurations close, until the scan came back to it.
     - low
     - ``GLOBAL_CFG.SPILL_EN`` is registered in the cycle of the table read.
     - spill exit_scan 1 and 2 and the other spill unit tests (passed); no
       test places a commit in the window
   * - G4
     - Refill issues a burst after reading ``REFILL_TARGET`` from the table in
       cycle c and comparing with ``REFILL_POOL_SIZE`` in c + 1, so a COMMIT
       completing in c mixes the two configurations for one issue.
     - low
     - Not changed yet. The issue check should register
       ``REFILL_POOL_SIZE`` in the cycle of its table read.
     - none
   * - G5
     - No planned top-level run reset the block with an ``o_pfc_xoff`` bit
       high, so the gate and the port check of ``o_pfc_xoff`` in reset could
       not fail.
     - medium
     - A top-level test raises XOFF of one class and holds an enabled cause,
       then resets for one cycle and for 12 cycles.
     - top reset_xoff 1 (passed; failed before the change at cycles 11,692
       and 23,622)
   * - G6
     - Interrupt had ``o_irq`` high whenever a bit was set in both
       ``IRQ_STATUS`` and ``IRQ_ENABLE``, which contradicted Reset and
       initialization in the first reset cycle.
     - low
     - Interrupt and Ports name the gate with ``i_rst_n``.
     - regs reset_outputs 1 and 2 (passed)
   * - G7
     - The expected outcomes of the commit test depended on configuration
       that was not stated. With ``MIN`` above 0, for example, rule 2 admits
       before the pool is checked and the run cannot fail.
     - low
     - Each run starts from a stated base (``MIN`` 0, lossy, ``DYN_THRESH``
       0, WRED off, ``LIMIT`` 0xFFFF, E set) and changes one field, and the
       rule that decides the old and the new side is known.
     - admission commit_cycle 1 and 2 (passed)
   * - G8
     - The admission unit model compared the descriptor count with
       65,536 - ``DESC_RESERVE`` in unsigned arithmetic, so a reserve above
       65,536 admitted every lossy copy instead of dropping it.
     - low
     - The model subtracts in signed arithmetic.
     - admission commit_cycle 1 and 2 (passed)

Multicast copy counts
---------------------

The copies-left table is split into a table of copies, written by the set of
each replicated packet, and a table of copies counted down, written back by the
count-downs and cleared after reset. The plan was reviewed by working cases
through it before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Sets and count-down write-backs shared the one write port of the
       copies-left table, with the write-back first. 64-byte packets of c
       copies offered back to back ask for 1 + 1/c writes per cycle, so the
       queue of sets filled, replication held the first copy and
       ``o_in_tready`` fell. Packets of two copies were taken every 2.3 to
       3.3 cycles instead of 2 (Multicast).
     - high
     - Each table has a writer of its own. The copies are written at the set,
       and the count of launched copies is written back by the count-down and
       set to 0 by the last copy. The second table is kept in words of 64
       cells and cleared in the 1,024 cycles after reset. Sets are never held,
       and the class release keeps its two-cycle latency.
     - copies-left unit tests full_rate 1 and 2 (failed before the fix with
       the set ready low from cycles 1,119 and 1,120, passed after),
       neighbours 1 and 2 and the earlier unit tests (passed); mcast_rate 1,
       mcast_basic 1, random_mix 1 (passed); mcast_rate_launch 1 and 2
       (passed, every group at c cycles a packet)
   * - N2
     - Mutant row 86 wrote its fault into a line of the queue of sets, which
       the fix removes, so ``make mutants`` could no longer apply it.
     - medium
     - Row 86 left the table, and row 95 was drawn by ``draw-files`` in the
       rewritten module.
     - row 95 against copies-left unit test random 1 (killed)
   * - N3
     - A later set no longer overwrites the count of a cell, so a copy that
       counted down twice or never would leave the count of its first cell
       wrong until the next reset, and every later packet on that cell would
       get its class release at the wrong copy.
     - low
     - None in the RTL, because every admitted copy is launched or popped
       exactly once (Counters). An assertion flags a count-down past the
       copies of its packet. The top-level runs that reach reset, seven
       copies, partial drops and spill pops were added to the plan.
     - mcast_reset 1, incast_lossless_mcast7 1, mcast_partial_drop 1,
       mcast_lossless_spilling 1, incast_lossless_mcast_spill 1,
       spill_abandon_mcast 1 with ``START`` 1 to 3 (passed); copies-left
       unit test reset_mid 1 and 2 (passed)
   * - N4
     - The table of counted copies adds 24 fakeregfile macros (1,024 x 192,
       three columns of eight tiles), which the macro table did not hold, and
       a hand-made total would meet other changes of the same figure.
     - low
     - The rows of ``u_mcast_count`` were counted by synthesis of the unit.
       The block totals are left at the last full synthesis and say that it
       did not hold the new table.
     - ``make synth TOP=sht_mcast_count`` (32 + 24 macros, clock met by the
       layout estimate); ``make pnr-unit PNR_UNIT=mcast_count`` (8,667 cells,
       setup +128.8 ps WC and +414.7 ps BC, hold +75.1 ps WC and +17.2 ps BC,
       no DRC, routed netlist equal); full ``make synth`` not run

Scheduler deficits across a commit
----------------------------------

A commit that moves queue ranges between egress classes left a queue's deficit
in the slot of its former class while its new class read a stale copy from the
RAM. The fix was planned, the plan was reviewed by working cases through it
before the RTL was written, and the cases below were found by that work, by the
failing runs and by the review. Q7 and Q8 come from the review.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A commit moves a queue held in class A's slot into class B's range. B
       reads the queue's stale deficit from the RAM, and A's slot later writes
       its own value back over B's updates, so the queue has two deficits and
       is launched without cover.
     - high
     - V2 compares its queue with every slot. A hit in another class's slot
       takes the deficit from there and clears that slot in the same cycle,
       and the deficit goes to the visiting class's slot or to the RAM, so
       each queue has one deficit (Commit and the scheduler). Assertions
       check that no two slots hold one queue and that the RAM is never
       written for a queue a slot holds.
     - scheduler unit test range_commit 1 to 3 (failed before the fix with
       a_fast_covers, a_def_write_apart and a_weighted_charge, passed after),
       top-level sched_range_commit 1 to 3 (passed)
   * - Q2
     - The one-step search of B passes over such a queue and sets its owed
       flag, or chooses it on a cover flag formed from A's slot by a dequeue
       event, while its deficit is in A's slot (a_fast_covers,
       a_round_covers).
     - high
     - The commit clears every known flag, so each queue takes the slow path
       at its next visit, and a dequeue event sets the flags only from a
       current slot. The one-step search then meets no slot of another class,
       which an assertion checks.
     - scheduler unit test range_commit 1 to 3 (passed)
   * - Q3
     - The registered deficit write relied on the ranges of other classes not
       overlapping. After a commit, a slot is written back for a queue that
       another class reads in the same or the next cycle, and the read misses
       the write (a_def_write_apart).
     - high
     - V2 takes the deficit from a write that lands in the cycle of its read
       or in its own cycle, from the write register and a delayed copy of it.
     - scheduler unit test range_commit 1 to 3 (passed)
   * - Q4
     - A slot keeps the quantum from the configuration in which its queue was
       taken. A one-step search after a commit that passes over the slot's
       queue adds that old quantum, although the specification allows the old
       quantum only for a pass before the commit. One selection mixes two
       configurations.
     - medium
     - A visit that leaves its queue in the slot rewrites the slot's quantum
       from the active table and makes the slot current. A slot that is not
       current is never passed over by the one-step search, because its queue
       is not known.
     - scheduler unit test range_commit 1 to 3, whose model adds only the new
       quantum for a pass after a commit (passed)
   * - Q5
     - A commit cuts a class's range to zero with ``QBASE`` on the queue the
       class waits for. The class then catches that queue's next packet from
       its dequeue event, outside every range of the class.
     - medium
     - A catch needs a current slot, which holds a queue of the class's own
       range.
     - scheduler unit test range_commit 1 to 3, which draws empty ranges at
       random bases (passed); top-level sched_range_commit 1 to 3 (passed)
   * - Q6
     - A queue launched by class A just before a commit moves to class B. B's
       first visit does not see the queue, because it is busy, and moves its
       pointer past it or adds quanta to the next queues, against the rule
       that a child whose next packet is unknown keeps its place.
     - medium
     - After a commit no queue-level selection starts until every packet
       launched up to cycle t + 1 has had its dequeue event (Commit and the
       scheduler). An assertion checks that no launch falls in that hold.
     - scheduler unit test range_commit 1 to 3 (passed)
   * - Q7
     - The first form of the hold took the OR of the next busy flags, which
       put the decode of the launch's queue over 1,024 flags ahead of a
       1,024-input OR, on a block that misses setup by 131 ps.
     - medium
     - The hold ends when a count of launches in flight, raised by each launch
       and lowered by each dequeue event, reaches zero, so no wide OR is
       added. An assertion checks the count against the busy flags.
     - synthesis of the scheduler alone (``make synth TOP=sht_sched``, layout
       estimate): no path of the queue level is among the twelve worst, whose
       last is at -21 ps, against -84.6 ps for the visit's first stage before
       the change. The worst path, at -105.8 ps, is a class shaper's bucket
       update, whose RTL the change does not touch and which was at -82.8 ps
       before.
   * - Q8
     - The known flags, the hold and the catch gate act at every commit, not
       only at range moves, and the top-level tests of commits without range
       moves were not in the planned runs.
     - low
     - They are run: sched_mode_commit 1, sched_mode_flip 1 and 2,
       sched_small_quantum 1, sched_reset 1 and sched_1024_queues 1 and 2.
     - top-level runs listed in the fix (passed)

Refill read tags
----------------

Refill reads with 64 tags, and the tag of a block's burst 0 also named the
store that held its header until the last burst of the block had committed.
The plan to free that tag at its own commit was reviewed by working cases
through it before the RTL was written. T1 is the failure that the plan set
out to close.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Bursts 1 to 3 of a block read ``COUNT`` and their slot entries from the
       header store by the tag of burst 0, so that tag stayed busy until burst
       3 committed. With 64 or more queues each holding a committed header and
       waiting for a tag for its next burst, no tag could be freed, and refill
       served no queue again (a low ``REFILL_TARGET`` makes each queue stop
       after burst 0 until H drains).
     - high
     - The commit of burst 0 copies ``COUNT`` and the slot entries of bursts 1
       to 3 into a 1,024-entry RAM by queue, and every tag is freed once its
       own commit is applied. A queue commits in issue order, so it has one
       such block at a time. Refill states that a tag is reused only after its
       burst has committed and never waits for a burst not yet issued.
     - refill unit tests many_queues 1, 2 and 3 with ``+READY=15`` (80 queues,
       target 2 cells, reads in 100 to 400 cycles; they stopped committing at
       cycles 3,772, 6,854 and 7,409 before the fix, and pass) and
       many_queues_deep 1 and 2 (passed); spill_held_budget 3 (passed);
       refill_many_queues 1 to 3, 1 with ``+QUEUES=90 +REFILL_TARGET=7`` and 4
       with ``+QUEUES=66`` (passed); the assertions that at most four tags are
       held after their commit starts and that bursts 1 to 3 read the copy of
       their own block, in every refill test
   * - T2
     - The copy needs a 1,024 x 365 RAM, 46 fakeregfile 128 x 64 macros by
       the wrapper's packing, so refill grows from 52 to 98 macros, and its
       layout (35% core utilization in macro columns) was sized for the
       smaller count.
     - medium
     - The refill rows of the RAM table and of Unit sizes are taken from
       ``make synth`` with ``SYNTH_UNIT_BORDERS=1`` of this state: 94,424
       cells, 17,706 registers, 98 macros and 38,067 um\ :sup:`2`. The same
       run counts 2,223 fakeregfile macros and 1,014,435 cells in the block
       and misses the clock by 22 ps by its layout estimate, on a path of the
       scheduler. The block totals and the other units' rows of both tables
       were not recounted and predate changes outside refill. The refill
       layout was not run again.
     - ``make synth`` (ran, 46 macros for the RAM); ``make pnr-unit
       PNR_UNIT=refill`` not run
   * - T3
     - The first text of the rule said a tag is held until its burst commits.
       The tag is freed when the issue side applies the commit, a few cycles
       later and after any abandon, segment start or written block waiting for
       the same slot, so a model that frees the read ID at the append would
       expect it sooner. The copy of the header was described in the
       specification, where no port shows it.
     - low
     - Refill says a tag is reused only after its burst has committed, or for
       a flushed read after its last beat. The copy is described in the
       microarchitecture.
     - text only
   * - T4
     - The queue manager model of the refill testbench launched packets before
       their append event was sent and could send both event sides of one
       queue in a cycle, which the queue manager never does. With a target of
       2 cells the refill's count of H was left high and a queue with an open
       packet waited for ever, a fault of the testbench and not of refill.
     - low
     - The model launches only packets whose append event was sent, sends H as
       it is when the event leaves, and sends one side of a queue's events in
       a cycle.
     - every refill unit test (passed)

Refill decisions across a commit
--------------------------------

Refill read ``REFILL_TARGET``\ :sub:`q` from the queue table in the cycle of
its evaluation and ``REFILL_POOL_SIZE`` one cycle later, so a COMMIT completing
in that cycle gave a burst that neither configuration allows. F1 is that
failure. The plan to take both from the cycle of the table read was reviewed by
working cases through it before the RTL was written, and F2 to F4 come from the
review.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - One queue with H at 148 cells, ``REFILL_POOL_USED`` at 124 and
       ``REFILL_POOL_SIZE`` 288, so 124 + 7 > 288 - 160. A COMMIT to
       ``REFILL_TARGET`` 50 and ``REFILL_POOL_SIZE`` 5,000 completing in the
       cycle of the evaluation's table read took the old target 500 with the
       new pool, and a burst was read.
     - high
     - The pool size, less ``LANDING_RESERVE``, is registered in the cycle of
       the table read, and the ordinary and loan checks use only that
       register.
     - refill unit test commit_mix 1 to 3 (failed with 10 errors at each
       seed before the fix, pass); top-level refill_commit_mix
   * - F2
     - Taking every field from the table-read cycle lets a decision formed in
       t + 1 use the configuration of t, which the Commit rule alone does not
       allow, and the plan named no decision cycle, so no check at the ports
       could judge the burst.
     - medium
     - Refill states its decision cycle (the cycle of the ``QCFG_REFILL[q]``
       read), that every field comes from the configuration active in it, and
       that the read reaches AR no earlier than 8 cycles later, as admission
       states its decision cycle.
     - refill unit test commit_mix (checks the decision against the
       configuration of its read cycle and the read at least 7 cycles later at
       the unit's port)
   * - F3
     - A top-level test that commits at phases unrelated to the evaluation can
       miss the one cycle in which the mix occurs, and pass on the faulty
       design.
     - low
     - The top-level test repeats the commit pair 30 times at random waits and
       is shown to fail on the design before the fix.
     - top-level refill_commit_mix 1 to 3
   * - F4
     - With admission checking the reservation under its own cycle's
       configuration, a commit that lowers the pool between the two checks
       refuses a burst that refill allowed, a path the plan's tests never ran.
     - medium
     - Refill states the outcome of a refused reservation: no tag, no loan,
       R and the queue's bursts unchanged, the grant answered as unused, and
       the queue evaluated again at its next grant.
     - refill unit test commit_mix (69 refusals a seed, more than the 64 tags,
       with the grant answer, the next request and the tags checked); the loan
       case is not set up

DRAM arbiter weight across a commit
-----------------------------------

The DRAM arbiter loaded a queue's quantum when it took the queue and added it
when it moved on, and it read the weight again only when the next queue was
another one, so a queue alone with DRAM work kept the weight of the
configuration in force when it was first taken. H1 is that failure, found by
reading the units for decisions that use two configurations. The plan to read
the weight at every take was reviewed by working cases through it before the
RTL was written, and H2 to H4 come from the review.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - A queue alone with DRAM work and ``DRAM_WEIGHT`` 1 (quantum 4) is
       committed to weight 64. When a second queue gets work, the first one's
       deficit still grows by 4 at its next leave, so it gets about 4 bursts in
       that round where the specification gives it 256.
     - low
     - Every take loads the quantum read for the queue taken, the same queue
       found again included.
     - dram_arb unit test weight_commit 1 to 3 (failed at seed 1, cycle
       5,538, with 17 grants where 417 were expected, before the fix; passes
       at seeds 1 to 8)
   * - H2
     - The plan let a visit keep the quantum of its take read, so a leave
       thousands of cycles after a commit would still add the old quantum
       (q1 at weight 64 inside a 64-block visit, committed to 1, takes 64
       more blocks while q2 gets one), against the Commit rule.
     - medium
     - The arbiter takes the commit pulse. In t + 1 its table port reads the
       current queue's weight, which every leave adds from t + 2, and the
       look-ahead reads of the old bank are dropped, so no queue is taken
       from t + 1 to t + 4. A leave in t + 1 still adds the old quantum, as
       DRAM arbitration states.
     - weight_commit (commits 3 cycles before to 2 after a leave, and inside
       a long visit of a queue alone); a copy without the reload failed at
       seed 1, cycle 8,657
   * - H3
     - A look-ahead read held until a later take could carry an old weight
       for as long as the current visit lasts.
     - medium
     - None needed: the look-ahead reads every cycle and a take uses the read
       of the cycle before it, and after H2 the weight added no longer comes
       from the take read.
     - weight_commit (the second queue's weight committed while the
       look-ahead reads it)
   * - H4
     - A take from idle, a queue retaken without its own read, or the
       quantum register after reset could add a stale or zero quantum, and a
       test that drives the table input or changes weight 0 to 1 could not
       show it.
     - low
     - The quantum is loaded at every take and reset to the quantum of weight
       0 (4), with an assertion that it is never 0. The unit testbench drives
       the table data as the bank flip does (the register block's table is
       not in the unit bench), with quanta that always differ and weight 0 on
       both load paths.
     - weight_commit phases with weight 0 and 255 and an idle queue 0; the
       case of a second queue whose work comes and goes at every visit is not
       tested

Refill segment starts at 575 MHz
--------------------------------

The refill layout of the sources with the header copy missed WC setup by
25.4 ps, from the segment start's queue number at the port through the
1,024-to-1 select of the pending abandons into the start FIFO, and BC hold by
0.5 ps at a header-copy macro's write data. The first plan registered the
segment starts and written blocks for one cycle. It was reviewed by working
cases through it before the RTL was written, and the review refused it (L1). The
select was split across the FIFO instead, with the same behaviour in every
cycle, and the start slots of the section Refill abandons and restarts later
replaced that FIFO. L2 and L3 were found by this review and are closed by the
start slots and the request check of the landing unit.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - With starts delayed a cycle, a start of q arriving in the cycle q's
       abandon is popped reaches the FIFO head when another queue's abandon
       holds the lock, so it waits for that whole walk; a block of q's new
       segment written and reported meanwhile is applied first and cleared by
       the start, and q never drains.
     - high
     - No delay. The start's high seven queue-number bits pick the 8-bit
       group of pending abandons that holds its queue when it arrives, the
       group is stored with the start, and the low three bits pick the
       queue's bit at the FIFO head, the value the one-bit flag held before.
     - every refill unit test and the top-level refill tests (same results as
       before the change); a harness outside the project ran the old and new
       unit side by side for 3 x 200,000 random cycles with no mismatch. Starts
       while the queue's abandon is pending are sent by the tests of L2
   * - L2
     - A start that waits on the lock (its own flag set, or queued behind
       another queue's waiting start) lets a written block of its queue's new
       segment be applied first, and the start then clears the written count,
       so the block is never read and the queue never drains.
     - high
     - The start slots (see Refill abandons and restarts).
     - refill unit tests start_behind_abandon and start_behind_start;
       top-level spill_restart_abandon (each failed before the fix, passes)
   * - L3
     - A header read of a queue's old segment that fails again after the
       queue's abandon is queued raises a second abandon request, which the
       spill engine takes for the queue's new segment, so two abandons of one
       queue are queued and the first pop clears the pending bit of the
       second.
     - high
     - The request check of the landing unit (see Refill abandons and
       restarts).
     - refill unit test reread_after_abandon; top-level
       header_reread_abandoned (each failed before the fix, passes)
   * - L4
     - Registering the abandon events under the names of the existing ports
       would take the walk's flush for the spill report.
     - low
     - Does not apply: no new register or port.
     - text only
   * - L5
     - Unreset valid flops ahead of the FIFOs would push a start held over
       from before a reset.
     - low
     - Does not apply: nothing is registered ahead of the FIFOs.
     - text only

Scheduler buckets and commits at 575 MHz
----------------------------------------

The scheduler laid out on the sources with one deficit per queue across a
commit missed WC setup by 145.0 ps, on the shaper bucket update (built as one
42-bit carry chain), on the reset through a shaper's charge logic and on the
queue search to ``o_qcfg_rd_qid``. Reading the units for decisions that use two
configurations found J1 and J2 in the same shapers. The plan to hold each
bucket in segments with registered carries, and the other changes of the
scheduler's paths, were reviewed by working cases through them before the RTL
was written, and J3 to J5 come from the review.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - Shaper eligibility used the ``SHAPER_EN`` of the selection cycle and
       the charge the ``SHAPER_EN`` of the launch cycle. A 9,216-byte packet
       selected unshaped in t and launched in t + 1 under a commit that
       enables the port shaper (1 byte a cycle, 1,000-byte bursts) was
       charged, and the port waited about 8,200 cycles; a commit that
       disables it left a shaped packet uncharged. The class shapers had the
       same fault.
     - medium
     - The charge takes the ``SHAPER_EN`` of the grant, registered beside the
       launch's class modes.
     - top-level shaper_enable_commit 1 to 3 at the port and class levels
       (failed in every round with a launch in t + 1 before the fix);
       scheduler unit test shaper_enable 1 and 2 (a copy with the live enable
       fails seed 1)
   * - J2
     - A commit's rates and bursts reach the bucket values from t + 3, where
       the Shapers section said they apply from the next cycle.
     - low
     - The Shapers section and the Commit rule state t + 3. A bypass in
       t + 1 would lengthen the bucket path.
     - scheduler unit tests with the per-cycle check of the bucket signs
       against the testbench's buckets; shaper_commit
   * - J3
     - Cap limits registered from the configuration could lag a commit by a
       cycle behind the burst, so a raised cap lets a full bucket jump to the
       new burst and a lowered cap with a charge leaves the bucket 401 bytes
       richer for good.
     - high
     - None needed: every term of the update (rate fraction, rate less
       charge, burst less charge and the cap limits) is registered on one
       edge from one cycle's configuration, and the compare is signed over
       the whole 42 bits, so a negative limit works.
     - shaper_commit and the per-cycle sign check (shaper_pir,
       shaper_two_pass, shaper_throttle, shaper_lat, shaper_commit,
       shaper_enable); assertions on the segmented value against fill, cap
       and charge; a rate changed from 0 to 0xFF_FFFF at a commit is not run
   * - J4
     - A port deficit plus quantum formed a cycle ahead would use the old
       quantum in t + 1.
     - medium
     - Does not apply: that change was not made.
     - text only
   * - J5
     - A visit request no longer gated by the stop could move the round-robin
       pointer or load the visit's slow flag in a stopped cycle.
     - low
     - The pointer is gated by the stop as the start is, and the visit's data
       registers are read only under their valid flag.
     - scheduler unit tests reset 1 and 2 and range_commit 1 to 3;
       sequential equivalence of the visit unit is not run

Refill abandons and restarts
----------------------------

The plan gives refill's segment starts their own slots, each waiting only for
its own queue's abandon, and raises an abandon request only for a tag that is
neither flushed nor withdrawn, which closes L2 and L3 (see Refill segment
starts at 575 MHz). It was
reviewed from the specification and the plan, without the RTL, before the RTL
was written. Each finding was then checked against the spill engine, the tag
table and the landing unit.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A second header failure decided a few cycles around a failing write
       response of the same segment, before the withdrawal reaches the tag,
       still raises a request, which the spill engine might keep until the
       queue spills again.
     - high
     - Does not apply: the spill engine takes a request only in the cycle it
       arrives and drops it while the queue's abandon is wanted or in progress,
       which lasts until the queue manager has carried out the abandon. An
       assertion checks that no request is raised for a queue whose abandon is
       queued in refill.
     - assertion a_request_once in every refill unit and top-level run; refill
       unit tests reread_after_abandon (also with the write error first) and
       reread_two_tags, top-level header_reread_abandoned
   * - U2
     - Two tags of one segment whose second header failures arrive on
       consecutive beats raise two requests, because the first request
       withdraws the tags a cycle too late for the second.
     - high
     - A request is also suppressed while a request for the same queue is in
       the output register.
     - refill unit test reread_two_tags (failed before the fix, passes)
   * - U3
     - A new segment's start could reach refill before the abandon of the old
       one, and the later abandon would clear it.
     - high
     - Does not apply: the spill engine's abandon report is the event that
       sends the queue's abandon command, so the queue is ``NORMAL`` only after
       refill has the abandon. An assertion checks that a start and an abandon
       of one queue never arrive together.
     - assertion a_start_apart in every refill unit and top-level run;
       top-level spill_restart_abandon and abandon_churn (passes)
   * - U4
     - While its abandon waits, a queue can close, splice and start again, so
       two starts of one queue wait and several such queues overflow the
       start buffer.
     - high
     - A later start of a queue replaces the one waiting in its slot, whose
       blocks were returned at the splice with none written. The slots hold
       at most one start per queue.
     - refill unit test start_replaced (failed before the fix, passes);
       assertions a_one_per_queue and a_slot_room
   * - U5
     - A header retry after a failing write might clear the tag's withdrawal,
       so the retry is presented and its failure asks for an abandon.
     - medium
     - Does not apply: only a new issue clears a tag's withdrawal, flush and
       failure flags.
     - refill unit test reread_after_abandon with the write error first
       (passes)
   * - U6
     - A withdrawn tag whose retry lands before the flush might never be
       freed.
     - medium
     - Does not apply: a flushed tag is freed after its last beat and the
       walk of its landed cells.
     - refill unit tests abandon_mid_flight and reread_after_abandon (pass)
   * - U7
     - A pick over the slots feeding the state RAM address would add about
       four logic levels.
     - medium
     - The start is registered as it arrives and goes through a slot, and the
       chosen slot loads a head register that the state pipeline reads, so a
       start reaches the state three cycles after it arrives at the earliest.
       Its pending bit
       is selected from the registered queue number, off the input port.
     - refill layout (see the README); the start latency in every refill
       unit test
   * - U8
     - In a compacting buffer an entry moved in the cycle of its abandon's end
       would keep its wait bit.
     - medium
     - Does not apply: slots do not move. The end clears the slot of its queue
       by a full compare, and a start landing in that cycle takes the cleared
       bit.
     - assertion a_wait_is_pending; refill unit tests start_behind_abandon,
       start_behind_start and start_replaced (pass)
   * - U9
     - A start taking its pending bits from a lagging copy of the abandon
       flags could wait for ever.
     - medium
     - The bit is selected from the flags that the abandon's end clears, in
       the cycle the start is written to its slot, less an end of its queue in
       that cycle.
     - assertions a_wait_is_pending and a_no_wait_unlocked; refill unit
       tests start_behind_abandon, start_behind_start and start_replaced
       (pass)
   * - U10
     - The plan relied on the spill engine never reporting a block written or
       a failed write for a stale block, which the specification does not
       state.
     - medium
     - Checked in the spill engine (both are gated by its stale flag) and
       asserted in refill for every queue whose abandon is queued.
     - assertions a_written_live and a_wr_err_live, with the spill engine
       present in top-level spill_restart_abandon and abandon_churn (pass)
   * - U11
     - The slot count rested on starts arriving several cycles apart.
     - low
     - Asserted instead: a landing start always finds its queue's slot or a
       free one.
     - assertion a_slot_room; refill unit test start_replaced, top-level
       spill_restart_abandon (pass)
   * - U12
     - The check that no block is counted written ahead of its start covered
       only some of the slots.
     - low
     - The assertion compares with every slot, the landing register and the
       head register.
     - assertions a_written_after_start and a_written_after_landing; refill
       unit tests start_behind_abandon and start_behind_start (pass)
   * - U13
     - The specification did not say what a late second header failure does
       or whether it counts.
     - low
     - The Errors section states that a segment is abandoned at most once, and
       that the failing read still counts once in ``RRESP_ERR_CNT``.
     - text; refill unit test reread_after_abandon, which counts the read
       error pulses exactly; top-level header_reread_abandoned and
       abandon_churn, which compare ``RRESP_ERR_CNT`` exactly with the failed
       read bursts (pass)
   * - U14
     - A second abandon of a queue that got past the fixes would let the first
       one's end clear the queue's pending bit.
     - low
     - Not changed: an assertion checks that no abandon arrives for a queue
       whose abandon is queued.
     - assertion a_abandon_once; top-level header_reread_abandoned and
       abandon_churn (pass)
   * - U15
     - Unreset slot fields could leave the state pipeline's select unknown.
     - low
     - The slots' valid and wait bits and the head's valid bit are reset.
     - refill unit test start_behind_start with a four-state start
   * - U16
     - The plan left out the layout, the documents and tests of U1 to U5.
     - medium
     - The refill unit was laid out again, and the documents and tests above
       were added.
     - refill layout; refill unit tests start_behind_abandon,
       start_behind_start, start_replaced, reread_after_abandon and
       reread_two_tags, top-level header_reread_abandoned, abandon_churn and
       spill_restart_abandon
   * - U17
     - A read of the RTL after it was written: six start slots suffice because
       a waiting slot needs a queued abandon and refill queues at most four.
       The spill engine reports abandons with no back-pressure, so a fifth
       report while four are queued is lost and its queue hangs.
     - high
     - Not fixed: the spill engine must take an abandon only while refill has
       room, which changes the spill engine and its layout (see the README's
       known issues).
     - top-level abandon_burst (fails at seeds 1 to 3, a known failure;
       passes with four queues failing)

Spill grants and abandons at 575 MHz
------------------------------------

The spill engine's layout missed setup on the path from the DRAM arbiter's grant
queue number through the 1,024-way work select and the idle abandon take to the
enables of 2,048 queue flags. The plan takes a picked abandon ahead of a grant
that arrives in the same idle cycle and keeps that grant for after the abandon,
so the grant no longer reaches the flags. Reading the turn engine for the plan
found that an idle engine still showed the queue of its last turn to the abort
test (V0 below). The plan was reviewed from the specification, the plan and the
turn engine before the RTL was changed.

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V0
     - Queue L's turn is stored and the engine is idle. A write response of L
       then fails, and before the abandon pick reaches L a grant of another
       queue G is taken. The abort test reads L's abandon flag, so G's turn
       is aborted and G's segment is abandoned with no failed write or read of
       its own.
     - high
     - The abort flag is cleared while the engine is idle.
     - spill unit test idle_meet and the bench's check that every abandon has
       a failed write or an abandon request behind it (72 unexplained abandons
       at seeds 1 to 6 on the sources before the fix, none after); top-level
       bresp_after_turn (a queue with no failing response dropped packets on
       the sources before the fix)
   * - V1
     - The edits move the lines of mutant rows 31, 32 and 79, and the mutant
       run stops on a row whose line no longer holds its text.
     - medium
     - Row 32 follows the new abandon take line with the same fault, and rows
       31 and 79 follow their lines.
     - mutant rows 31, 32, 74 and 79, each killed
   * - V2
     - A test that aims grants only at the idle cycle after an abandon job
       never reaches V0, because the queue shown then is the one just
       abandoned. The pick's lap is about 66 cycles, not 33.
     - medium
     - idle_meet also places grants while the pick is still groups away from
       the failing queue.
     - spill unit test idle_meet, which failed on the sources before the fix
   * - V3
     - A check that a used grant is followed by a pop of its queue fails on a
       closing queue, whose kept turn pops nothing.
     - low
     - A grant counts as served when its turn starts or its queue is
       abandoned.
     - spill unit test idle_meet (pass)
   * - V4
     - The abandon_burst figures in the known issues could change once idle
       abandons go first.
     - low
     - abandon_burst was run again at seeds 1 to 3: "sht_refill: abandon
       lost" fires 3, 4 and 4 times, as before.
     - top-level abandon_burst (known failure at seeds 1 to 3)
   * - V5
     - The plan's runs left out the full-size synthesis, whose figures the
       README gives.
     - low
     - make synth was run on the changed sources.
     - make synth
