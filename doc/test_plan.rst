Test plan
=========

Shehnai-TM is verified at the top level by a testbench of plain SystemVerilog
classes around ``sht_top`` and a C reference model called through DPI. Both are
written from the Shehnai-TM interface specification. The testbench drives the
ingress stream, the APB registers, one MAC per egress port and the DRAM slave,
and it judges the block only by what it sees at the ports and registers.
Expected values come from the reference model or from the test's own reading of
the specification, never from the design.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Component
     - File
     - Job
   * - top
     - ``dv/tb/tb_top.sv``
     - clock, reset, ``sht_top``, port rules checked every cycle, watchdog,
       choice of test by ``+TEST``
   * - interfaces
     - ``dv/tb/sht_tb_if.sv``
     - ingress, egress with credits and PFC, APB, AXI and reset
   * - ingress driver
     - ``dv/tb/sht_tb_pkg.sv``
     - one packet at a time from a mailbox, sideband on the first beat,
       optional idle gaps and garbage sideband on later beats, forced beat
       counts for length errors
   * - APB driver and firmware
     - ``dv/tb/sht_tb_pkg.sv``
     - APB4 accesses with wait-state checks, queue ranges, thresholds, pools,
       classes, COMMIT and the polls of ``INIT_DONE`` and ``COMMIT_DONE``
   * - MAC model
     - ``dv/tb/sht_tb_pkg.sv``
     - one per port, drains at 25, 25, 25, 25, 100 and 10 Gb/s with 20 bytes of
       wire overhead per packet and returns one credit per beat drained. A test
       can withhold a port's credits and return them one at a time, and never
       returns more credits than beats drained
   * - egress monitor
     - ``dv/tb/sht_tb_pkg.sv``
     - random ``i_eg_tready``, reassembly by ``o_eg_tdest``, payload, keep and
       sideband checks, per-queue sequence check, credit bound per port
   * - DRAM slave
     - ``dv/tb/sht_tb_pkg.sv``
     - AXI4 slave with a sparse memory, 44.5 bytes per cycle shared by reads
       and writes, configurable latency and jitter, responses out of order
       across IDs and read beats of different IDs interleaved (AXI order
       within one ID), injected errors, burst and ID checks, decode of every
       written block
   * - counter checker
     - ``dv/tb/sht_tb_pkg.sv``
     - reads the counters over APB at quiescent points and compares them with
       the model
   * - tests
     - ``dv/tb/sht_tb_tests_pkg.sv``
     - environment and one class per test
   * - migration tests
     - ``dv/tb/sht_tb_mig_pkg.sv``
     - spill set up through the registers, paced traffic per queue, state
       polls and the checks after a drain
   * - scheduler tests
     - ``dv/tb/sht_tb_sched_pkg.sv``
     - backlog-keeping traffic source, one class per scheduler test, share,
       strict, rate and pause checks
   * - reference model
     - ``dv/model/sht_model.c``
     - admission, accounting, migration, queue order and byte bookkeeping
   * - scheduler model
     - ``dv/model/sht_model_sched.c``
     - scheduler configuration per commit, certain backlog of every queue,
       class and port, byte shares, strict precedence, shaper rates and pause
       gating over time spans

Every packet carries its own identity in its first 16 bytes: a tag and the
queue in word 0, a packet number in word 1, the per-queue sequence number in
word 2 and a checksum of the rest of the packet in word 3. The remaining words
are a hash of the packet number and word index. The egress monitor checks every
byte below the keep mask against this pattern, so a lost, repeated, reordered
or corrupted beat is found at the beat where it happens.

Reference model
---------------

The model takes every ingress packet with the cycles of its first and last
beats, in ingress order, which is the decision order. It applies the decision
rules, the counter transitions and the LFSR of the specification, keeps the
per-queue FIFOs and records the bytes sent per queue, egress class and port.
Configuration reaches it as a copy of every APB write that was not refused, and
a COMMIT starts a new active configuration from the next cycle. A decision
whose window of cycles f to f + 8 holds a commit is computed under both
configurations.

A decision is observed at the ports only. A packet that leaves was admitted. A
packet that never leaves was dropped, which is known once a later packet of
the same queue has left or the test has drained. The mark comes from
``o_eg_tuser``.

Releases are not visible at the ports, so the model bounds them from what is.
The launch of a packet comes after its last ingress beat and before its first
egress beat, and the beats launched to a port and not yet sent never exceed the
port's initial credit plus the credits returned. For the decision of a packet
whose first beat is taken in cycle f, a release is certain when the released packet's
first egress beat came in cycle f - 7 or earlier. A release is possible when
its launch could have come by cycle f + 8, as far as the credits allow. The
model computes the decision with the certain releases only and with all
possible ones. When the two agree, the decision is checked exactly. When they
differ, either outcome is accepted, the model follows the design, and a charge
that cannot be told apart (minimum against pool, or shared against headroom)
marks the counters it touches as unsettled until they drain to zero. An early
TLAST correction is taken as certain 24 cycles after the last beat.

Every change of ``o_pfc_xoff`` is passed to the model. When an exact decision
takes a lossless class's shared usage to its XOFF threshold, the output must
be high at some cycle from f to f + 16 (the decision window of 8 cycles and
``XOFF_LAT_MAX``). When a release takes it below XON, the output must be low at
some cycle from the released packet's last ingress beat to 15 cycles after its
first egress beat (``REL_LAT_MAX`` and ``XOFF_LAT_MAX`` after a launch that
comes before that beat).

Scheduler bookkeeping
~~~~~~~~~~~~~~~~~~~~~

The launch order cannot be predicted packet by packet from the ports, because
the cycle of each selection is the design's own. The scheduler model therefore
judges spans of time. It keeps the active scheduler configuration of every
commit (class ranges, ``STRICT`` and ``QUANTUM`` at the three levels, rates,
``CLASS_MODE`` and ``PORT_CREDIT_INIT``) and, for every packet that leaves,
the cycle of its last ingress beat, its first and last egress beats and its
bytes.

A packet is taken as enqueued 64 cycles after its last ingress beat. Its
launch comes before its first egress beat and no earlier than its launch floor.
The floor is the cycle in which the port's returned credits, plus
``PORT_CREDIT_INIT``, first cover the beats of the port's packets up to and
including this one, less two cycles. It is never earlier than 4,096 cycles
before the first egress beat, which matters only where a test sets the credits
so high that they bound nothing. A queue is certainly backlogged in a cycle
when its packets enqueued by then outnumber those whose floor has passed. A
class or port is certainly backlogged when one of its queues is. The model
learns a packet only when it leaves, so every check waits 20,000 cycles after
the end of its span.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - byte shares
     - For every distinct 200,000-cycle window inside the span, the weighted
       children of one parent that are certainly backlogged through the whole
       window must each get a byte share within 2% of its quantum over the sum
       of their quanta (a quantum of 0 counts as 65,536). The window fails as
       not steady when another child sends in it, a strict child sends in it,
       fewer than two children qualify or a commit falls in it
   * - strict precedence
     - A packet of a lower child (a weighted child, or a strict child of higher
       index) fails when a strict child of the same parent was certainly
       backlogged from its launch floor to its first egress beat. One such
       packet is allowed at the queue level (the candidate) and two at the
       class level (the held selection and the look-ahead) per backlog span of
       the strict child
   * - strict ports
     - With the egress stream the bottleneck, a packet of a lower port must not
       start while another lower port's packet still has more than 16 beats
       to send and the strict port is certainly backlogged. Both lower packets were
       then in progress at the later launch, so the strict port held no packet
       in progress and was eligible
   * - shaper rate
     - For every distinct 200,000-cycle window, the bytes of a certainly
       backlogged class or port must be within 1% of its ``CIR`` or ``PIR``
       times the window. The test states which pass applies
   * - pause
     - With ``i_pfc_pause[e]`` high from cycle r to cycle f - 1, no packet of
       lossless class e may have its launch floor at or after r + 2 and its
       first egress beat by f + 2

Counters are compared at quiescent points, where no beat has moved on ingress
or egress for at least 100 cycles and every MAC is empty. Every launched packet
has then left, so a packet still held was not launched in any earlier window.
When no port has its credits withheld, every admitted packet has left as well,
and the packets not seen are taken as dropped. The test then reads
``QSTAT_ONCHIP`` and ``QSTAT_MIN`` of every configured queue, ``POOL_USED``,
``ICLASS_USAGE``, ``DESC_USED``, ``FREE_CELLS``, the error counters and
``o_pfc_xoff``. Expected values are taken before the first read, and the check
fails if traffic moves during the reads.

DRAM slave and migration
------------------------

Migration is seen by the testbench on the AXI bus only. The DRAM slave keeps
what each spill burst writes and decodes a block when its fourth burst has been
written. The header and the 31 slot entries are checked against the block
format, slots past ``COUNT`` must be zero, and every cell is matched against
the packet pattern. A block that begins in the middle of a packet is matched to
the unfinished packet of its queue by its cell bytes, so a block is assigned to
its queue without knowing the segment chain. The slot entry of each cell must
carry the packet's ``EOP``, ``LAST_BYTES``, ``ERR`` and ingress class.

The first cell of a packet on the bus bounds its spill pop, which came at or
before that write beat. The slave reports the pop to the model with that bound,
and reports the cells of each refill burst to the model when its last beat has
arrived. A packet that leaves the block before all its cells were read back is
an error.

The model applies the transition table to these events. A pop releases the
packet's charges and adds its cells to DQ_q and DK_k, landed cells move from
DQ_q and DK_k to O_q and R, a packet is counted in D again with its last cell,
and the launch of a refilled packet releases O_q, R and D. A pop is certain for
a decision whose first beat comes 7 cycles or more after the pop's bound, as
for a launch. Landings are applied at quiescent points and at the refilled
packet's launch. Because pops and reservations may fall anywhere before the
bus shows them, a decision on a queue with spill enabled is also computed with
every refilled cell that may still be held plus 128 reserved cells (16 bursts of
8), and with every packet of every spilling queue taken as popped. Where the
outcomes differ the decision is accepted either way.

A segment is abandoned in the cycle of its failing response, which is either
the write response with the error or the failed header beat of the second
read of a block. The slave reports the abandon to the model with that cycle. A
spilled packet of that queue that never leaves is then counted as lost instead
of as a wrong drop, and so is a packet that came in before the abandon and
never reached the bus, up to 175 cells per abandon (the block being staged and
one maximum packet). Lost packets release their refill and DRAM cells.

A block whose staging had ended may finish its writes after the abandon. The
slave cannot see staging, so a block belongs to the abandoned segment when
the AW of its first burst was presented in or before the cycle of the abandon.
Its packets count as lost, and its last packet may be left unfinished without
error. A refill read of a block of the abandoned segment that is presented
after the abandon is an error, because such a block is lost and its contents
must never reach H.

A failed header is read once more under the tag of its first read. The read
again may be issued before the other beats of the failed burst have arrived,
because AXI keeps the order within one ID. It does not restart the block's
burst order, so bursts issued before it are not read again and the next new
burst of the block must follow the last one issued. A third read of a header,
or a read again under another tag, is an error.

At quiescent points of a migration test the block's bus must also be idle, and
the counter check adds ``QSTAT_DRAM`` of every configured queue and
``REFILL_POOL_USED``. After the final drain every spill queue must read
``NORMAL`` with no cell in DRAM, ``REFILL_POOL_USED`` and ``STATUS.DRAM_LOST``
must be 0, ``FREE_CELLS`` must be 65,536, no burst may be outstanding, and
without injected errors every written block must have been read back and no
packet lost.

.. list-table:: DRAM slave settings
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Effect
   * - ``latency``, ``latency_jitter``
     - cycles from the last W beat to B and from AR to the first R beat, plus
       a random 0 to ``latency_jitter`` per burst (``+LATENCY=N`` in tests
       that read it)
   * - ``bytes_per_cycle``
     - 44.5, the 25.6 GB/s of the DRAM at 575 MHz, shared by W and R beats
   * - ``ready_percent``
     - chance of ``AWREADY`` and ``ARREADY`` in a cycle
   * - ``interleave``
     - read beats of different IDs interleaved beat by beat
   * - ``error_write_bursts``, ``error_read_bursts``
     - SLVERR on the bursts of these numbers, counted from the start of the
       test
   * - ``error_write_addr``, ``error_read_addr``
     - SLVERR on bursts at an address, a given number of times
   * - ``fail_next_writes``, ``fail_next_reads``
     - SLVERR on the next n spill writes or refill reads
   * - ``fail_header``
     - SLVERR on the header beat of the next n refill reads of burst 0, all of
       one block
   * - ``fail_ring_writes``, ``fail_ring_reads``
     - SLVERR on the next n ring writes, or on every beat of the next n ring
       reads. The indices they carry are recorded, and a later spill write to
       one of those blocks is an error
   * - ``fail_data_beats``
     - SLVERR on one random beat of each of the next n refill reads of bursts 1
       to 3
   * - ``keep_on_write_error``
     - a write answered with an error leaves the memory unchanged
   * - ``errors_expected``
     - an abandoned segment is expected, otherwise it is an error

Running tests
-------------

Each line of ``dv/tests/list.txt`` is one run, a test name and a seed. A run
prints ``PASS name`` or ``FAIL name`` with its error count, and a failure ends
with ``$error`` so that the simulator exits with status 1. A test that made no
check fails. Every test has a cycle watchdog (3,000,000 cycles, or
``+TIMEOUT=N``). ``+CYCLES=N`` sets the measurement window of the line-rate
tests, and ``+TEST=line_rate +SIZE=N`` runs one at any packet size (0 for the
random mix). ``+SEED=N`` reseeds the testbench's random numbers.

The testbench builds with the design's file list followed by
``dv/tb/tb.f`` and ``dv/model/sht_model.c``, with ``tb_top`` as the top. The
project's test target starts the design from a random two-state value, so the
reset must clear every control state. The testbench also builds in Verilator
5.052 (``--binary --timing --assert``, with line and user coverage) for the
coverage target.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Feature
     - Tests
     - Checked
   * - admission rules 1 to 7, LFSR
     - every test
     - each decision against the model, exactly or as either outcome
   * - static thresholds
     - static_threshold_drop, credit_starve, counters_64_65_66
     - drops at limits of 1 to 144 cells, ``QSTAT_ONCHIP`` never above the
       limit
   * - dynamic thresholds and guarantees
     - guarantee_under_aggressor
     - a queue under its minimum never drops while aggressors fill the pool
   * - pool limit
     - jumbo_exact_fit
     - a 144-cell packet admitted with exactly 144 free cells, dropped with 143,
       and a 143-cell packet admitted after it
   * - release visibility
     - release_latency
     - a queue at its limit admits a packet whose first beat comes 7 cycles
       after the first egress beat of the packet that freed room. Earlier
       probes (1 to 6 cycles) are accepted either way and their outcome is
       printed
   * - WRED and ECN marking, LFSR
     - wred_ecn
     - WRED drops with ``ECN_MODE`` clear, marks of ECN-capable copies with it
       set, marks of a lossless class, every decision exact against the LFSR
       sequence
   * - lossless admission, XOFF and XON
     - xoff_xon
     - pool charges up to ``ICLASS_XOFF``, headroom after it, drops with
       ``LOSSLESS_DROP_CNT`` and ``IRQ_STATUS.LOSSLESS_DROP`` when headroom
       runs out, ``o_pfc_xoff`` rising within 16 cycles of the first beat of
       the packet that reaches XOFF (``ADM_LAT``, ``XOFF_LAT_MAX`` and 4 cycles
       of decision slack), XOFF held while headroom drains and cleared by the
       release that takes shared usage below ``ICLASS_XON``
   * - lossless incast
     - incast_lossless
     - ingress ports 1 to 5 send one lossless priority at their line rates
       (185 Gb/s) to four queues of the 25 Gb/s port 0, with packets of 64 to
       1,500 bytes, mostly 65. Each sender stops one pause delay (1 us, 575
       cycles, or ``+PAUSE_CYCLES=N``) after the class's XOFF and resumes one
       pause delay after XON. Headroom follows the formula of the
       specification. No lossless copy may be dropped
   * - COMMIT during traffic
     - commit_in_traffic
     - limits, WRED enables, ``ECN_MODE`` and ``PRIO_POOL`` changed by commits
       while packets arrive. A decision within 8 cycles of a commit is
       accepted under either configuration
   * - counters and transitions
     - counters_64_65_66 and every quiescent point
     - all counters against the model
   * - throughput
     - line_rate_64, 65, 66, 129, 1500, 9216, mix
     - at least 199 Gb/s on the wire over the window (200 Gb/s less 0.5% for
       the MAC queues at the window edges), no drop
   * - egress stream
     - egress_backpressure
     - beats held under ``i_eg_tready`` low, order, bytes
   * - credits
     - credit_starve, every test
     - beats sent to a port never exceed its credits
   * - length errors
     - length_errors
     - lengths 0 to 63 and above 9,216, TLAST early and late, ports 6 and 7,
       multicast to a group with no valid entry, ``LEN_ERR_CNT``,
       ``QID_ERR_CNT``, ``MCAST_DISCARD_CNT``, ``err`` and bytes on egress,
       ``IRQ_STATUS`` and ``o_irq``
   * - reset
     - reset_mid_traffic
     - reset asserted while an egress beat is offered and an ingress beat and
       an APB access are in flight, outputs low in reset, accesses in the first
       cycle after reset, a refused COMMIT before ``INIT_DONE``, ``INIT_DONE``
       within 1,100 cycles, no ingress beat before it
   * - registers
     - smoke, reset_mid_traffic
     - reset values, PSLVERR cases, byte strobes, refused COMMIT
   * - DWRR at the three levels
     - dwrr_shares, dwrr_shares_class, dwrr_shares_port, sched_small_quantum
     - byte shares of backlogged weighted children within 2% of their quanta
       in every 200,000-cycle window
   * - strict priority
     - strict_priority, strict_priority_port, sched_mode_commit
     - no launch of a lower child while a strict child is backlogged, beyond
       the held selections
   * - pause gating
     - pause_gating
     - no launch of a paused lossless class from ``PAUSE_LAT`` after the pause,
       port kept at line rate, lossy class unaffected, resume
   * - shapers
     - shaper_rates, shaper_commit, sched_reset
     - class and port rates within 1% of ``CIR`` or ``PIR`` in every
       200,000-cycle window, new rates and enables at a commit, buckets
       restarted by reset
   * - scheduler scale
     - sched_1024_queues
     - line rate on every port with all 1,024 queues backlogged, every queue
       served

Scheduler tests
---------------

Every scheduler test keeps its queues backlogged by topping each one up to a
fixed number of packets sent and not yet seen at egress, so a child's share
never depends on the offered load. Packets carry ingress priority 1, which no
test makes lossless. Unless a test says otherwise, the queue ranges and limits
are those of the standard setup (eight queues per class), the egress stream is
always ready and every port has its reset credit of 128 beats.
The results below are from the first design with the three-level scheduler.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Setup and checks
     - Result, seed 1
   * - dwrr_shares
     - Queues 0, 1 and 2 of class 0 (port 0) with quanta of 1,000, 2,000 and
       4,000 bytes and packets of 64 to 1,500 bytes. Queue shares in every
       window of the 240,000 cycles after a warm-up of 20,000
     - passes, shares 0.991 to 1.008 of their weights in 532 windows
   * - dwrr_shares_class
     - Classes 0 to 3 of port 4, two queues each, with quanta of 1,500, 3,000,
       4,500 and 6,000 bytes. Class shares in every window
     - passes, 0.995 to 1.004 in 2,114 windows
   * - dwrr_shares_port
     - Ports 0 to 4 with quanta of 500, 500, 750, 750 and 1,000 bytes, packets
       of 64 to 512 bytes, credits of 65,535 beats and ``i_eg_tready`` low 75% of the time, so the
       egress stream is the bottleneck. Port shares in every window
     - fails, no window in which every port is shown backlogged
   * - strict_priority
     - Queues 0 and 1 of class 0 strict, queues 2 and 3 weighted. Classes 8
       and 9 of port 1 strict, classes 10 and 11 weighted. Three phases of
       30,000 cycles, each ending the feed of the highest strict child. Strict
       precedence over all phases, and the weighted children served in the last
     - fails, queue level passes, strict classes get no precedence
   * - strict_priority_port
     - Port 4 strict with packets of 512 to 1,500 bytes, ports 0 to 3 weighted
       with packets of 4,096 to 9,216 bytes, credits and ``i_eg_tready`` as in
       dwrr_shares_port. The strict-port rule over 60,000 cycles
     - fails, 148 starts of a lower port beside another
   * - pause_gating
     - Class 2 of port 0 lossless, class 3 lossy, both paused together in
       eight rounds of 4,000 to 7,000 cycles, with port 0's credit at 80 beats.
       On every pause edge: no launch of class 2 from the rise plus
       ``PAUSE_LAT`` to the fall, port 0 drains at least 99% of its line rate
       while paused, class 3 keeps sending, class 2 sends again within 3,000
       cycles of the fall
     - passes, all 16 edges
   * - shaper_rates
     - Class 32 shaped at ``CIR`` 20 Gb/s and ``PIR`` 50 Gb/s beside the
       unshaped class 33 (expects ``CIR``), then alone (expects ``PIR``). Port
       2 shaped at 8 and 15 Gb/s with the stream always ready (expects
       ``PIR``), then with the other ports at 65,535 credits and
       ``i_eg_tready`` low 75% of the time (expects ``CIR``)
     - fails, class ``CIR`` and ``PIR`` and port ``PIR`` within 1%, no steady
       window in the port ``CIR`` phase
   * - shaper_commit
     - Class 32 alone on port 4. Shaper turned on at ``PIR`` 30 Gb/s, given
       45 Gb/s, turned off (at least 95% of the line rate in bytes), and turned
       on at 12.5 Gb/s, each by a commit in traffic and each rate checked in
       every window after a warm-up
     - passes
   * - sched_mode_commit
     - Queues 0 to 3 of class 0 and classes 8 to 11 with quanta of 250, 500,
       750 and 1,000 bytes and packets of 64 to 512 bytes, then queue 3 and
       class 11 made strict, then the quanta reversed, each by a commit in
       traffic. Shares before and after, strict precedence between
     - fails, shares and the strict queue pass, the class made strict gets no
       precedence
   * - sched_small_quantum
     - Queue quanta of 64, 128 and 256 bytes on port 0 and class quanta of 100,
       200 and 300 bytes on port 4, with packets of 64 to 1,500 bytes. Queue
       and class shares in every window
     - passes
   * - sched_1024_queues
     - All 1,024 queues in the 48 classes (22 or 21 each) with a quantum of 256
       bytes, eight packets of 64 to 256 bytes each. Every port at 99.5% of its
       line rate or more over 60,000 cycles, every queue served, fewer than 16 queues ever without a
       certain backlog
     - fails the load check (18 queues not shown backlogged), line rate and
       service pass
   * - sched_reset
     - Class 8 strict, classes 9 and 10 weighted, class 32 shaped at ``PIR``
       10 Gb/s with a burst of 4,000,000 bytes and idle for 100,000 cycles
       before reset in traffic, with accesses in the first cycle after reset.
       After the new commit, class 32 sends no more than its rate allows from
       the commit on, plus one packet, and class 8 keeps strict precedence
     - fails, the shaper bound after reset passes, the strict class gets no
       precedence

Migration tests
---------------

Every migration test configures the block as firmware would: the region in
``DRAM_BASE_LO``, ``DRAM_BASE_HI`` and ``DRAM_BLOCKS``, ``REFILL_POOL_SIZE``
(4,096 unless stated, never below 288), ``GLOBAL_CFG.SPILL_EN``,
``QCFG_MODE.SPILL_EN``, ``QCFG_SPILL`` and ``QCFG_REFILL`` of each spill queue,
with ``SPILL_EXIT`` at or below ``SPILL_TH`` and ``REFILL_TARGET`` below it
where the test does not say otherwise. The region is 8,192 blocks unless
stated. Every test checks delivery in order with unchanged bytes, the counters
at its quiescent points and the state after its final drain (see DRAM slave and
migration), and fails when no packet was written to DRAM or no block was read
back. The DRAM latency is 288 cycles (500 ns) unless stated.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checked
   * - spill_refill_mixed
     - three queues of port 0 at 60 Gb/s and three of port 4 at 140 Gb/s,
       packets of 64 to 1,500 bytes and then up to 9,216 bytes, 20% egress
       back-pressure, then port 4 held while it receives 120 Gb/s, so H stops
       at its target and the rest waits in DRAM. Counters with ``QSTAT_DRAM``
       and ``REFILL_POOL_USED`` at each drain and while the port is held
   * - spill_bandwidth
     - 150 Gb/s to four queues of port 4 and 48 Gb/s to one queue of each
       25 Gb/s port. Over a 30,000-cycle window (``+CYCLES=N``) the payload
       bytes of W and R beats together must reach 60% of the 44.5 bytes per
       cycle of the DRAM, with both spill and refill running. The figure is
       printed
   * - spill_25g_no_gap
     - a 25 Gb/s queue held with 240 packets of 1,000 bytes is released at
       500 ns latency. While the port is held, ``QSTAT_DRAM`` must show cells
       in DRAM and ``REFILL_POOL_USED`` may exceed ``REFILL_TARGET`` (96) by at
       most one burst and one partly landed packet. From the first beat the port's MAC
       receives until the queue's last packet, the MAC is never empty
   * - spill_100g_500ns
     - the same for a 100 Gb/s queue with 400 packets of 1,500 bytes,
       ``SPILL_TH`` 1,024 and ``REFILL_TARGET`` 512. The wire rate of the
       drain is printed
   * - respill_during_refill
     - DRAM latency 1,500 cycles, three rounds: port 4 held while a queue
       spills, spill turned off by a
       commit so the queue closes while refill reads its segment, then spill
       on again with a burst. A poll of ``QSTAT_STATE`` and ``QSTAT_DRAM`` must
       see ``CLOSING`` and then ``SPILLING`` with cells still in DRAM
   * - axi_read_ooo
     - eight spill queues with DRAM latency 60 to 560 cycles, half the
       ``AWREADY`` and ``ARREADY`` cycles, read bursts out of order and beats
       interleaved. Fails unless both happened
   * - lossy_to_lossless_commit
     - DRAM latency 2,000 cycles. Priority 3 (its own pool) and priority 1 spill from two queues of port
       0 while the port is held. With traffic running, a commit makes priority
       3 lossless on every port, so its packets are in T, in the spill pipe and
       in DRAM. ``COMMIT_DONE`` must stay low at every ``STATUS`` read while the
       slave holds a cell of the class, must rise after the drain, and no cell
       of the class may be written after ``COMMIT_DONE`` was read high
   * - refill_pool_deadlock
     - ``REFILL_POOL_SIZE`` 288, twelve 9,216-byte packets to each of six
       queues on five held ports, then all ports released at once. Every
       packet must leave, and ``REFILL_POOL_USED`` never exceeds 288
   * - partial_block_flush
     - runs at 40, 288 and 1,200 cycles of latency. A queue with
       ``SPILL_EXIT`` 0 stays ``SPILLING`` and gets single packets, each of
       which must leave within 20 latencies plus 5,000 cycles. Then six rounds
       in which a commit turns spill off in the middle of a spilling burst,
       with a packet staged and writes outstanding, and the port is released
       at a random time
   * - bresp_stale_block
     - a region of 64 blocks, so blocks are reused and hold old headers. The
       slave keeps the old contents of a failed write. One spill write fails:
       the block must never be read, ``BRESP_ERR_CNT`` must count 1,
       ``DRAM_LOST_BLOCKS`` at least 1, ``IRQ_STATUS.BRESP_ERR`` and
       ``DRAM_LOST`` set, ``STATUS.DRAM_LOST`` clear after the drain, exactly one segment abandoned and no packet delivered twice
   * - header_read_error
     - three refill bursts with one failed data beat each count 3 in
       ``RRESP_ERR_CNT``, and every packet with a cell in a failed beat leaves
       with ``err`` set. A header beat that fails once is read again, counts
       one burst and loses nothing. A header beat that fails twice abandons
       the segment: ``RRESP_ERR_CNT`` 6 in all, ``RRESP_ERR`` and
       ``DRAM_LOST`` in ``IRQ_STATUS``, a commit completes after the abandon,
       and after the drain priority 5 is made
       lossless by a commit that must complete
   * - header_read_error_mid_spill
     - the double header failure while the queue keeps spilling at 140 Gb/s,
       so the spill engine holds a popped packet of the queue
   * - dram_pool_empty
     - a region of 24 blocks (23 data blocks) filled by two held queues.
       ``IRQ_STATUS.DRAM_POOL_EMPTY`` must be set, every packet must leave in
       order, and a later spill must use DRAM again
   * - dram_pool_return
     - twelve rounds of spill and full drain on two queues in a region of 64
       blocks. Every round must spill and end with both queues ``NORMAL``, and
       ``DRAM_POOL_EMPTY`` must never be set, so the four blocks allocated
       ahead for each segment come back
   * - ring_errors
     - a region of 512 blocks, spill and drain rounds until the first ring
       write and the first ring read have failed, then two more rounds.
       ``BRESP_ERR_CNT`` and ``RRESP_ERR_CNT`` count 1 each,
       ``DRAM_LOST_BLOCKS`` 256, ``IRQ_STATUS`` has ``BRESP_ERR`` and
       ``RRESP_ERR`` but not ``DRAM_LOST``, no segment is abandoned, no packet
       is lost, and no block whose index the failed bursts carried is handed
       out again
   * - jumbo_exact_fit_spill
     - jumbo_exact_fit with spill enabled on the queues of the 9,216-byte
       packets, which go to DRAM and back
   * - reset_mid_spill
     - two resets, each with spill writes and refill reads outstanding, then an
       APB access in the first cycle after reset (a flop register, then a table
       window). The master must stay idle until spill is enabled again, and
       the next traffic must spill and drain
   * - incast_then_steady
     - four 25 Gb/s queues at 100 Gb/s for 5,000 cycles, then at 24 Gb/s (96%
       of their ports, seed 1) or 18 Gb/s (seed 2, ``+STEADY_GBPS=18``), with a
       100 Gb/s queue at 50 Gb/s beside them. The four queues have equal
       ``DRAM_WEIGHT``. At 24 Gb/s the four spilling queues need 192 Gb/s of
       DRAM, 94% of its peak, and at 18 Gb/s 144 Gb/s. ``SPILL_EXIT`` is 500 cells, above
       what a queue holds while its steady traffic loops through DRAM (about
       180 cells at 500 ns with a ``REFILL_TARGET`` of 200). 300,000 cycles after the incast every queue
       must be ``NORMAL``, DRAM must fall quiet, and no packet may drop

Port rules checked in every test
--------------------------------

* While ``i_rst_n`` is low, ``o_in_tready``, ``o_eg_tvalid``,
  ``o_apb_pready``, every AXI valid and ready output, ``o_pfc_xoff`` and
  ``o_irq`` are low (from the second cycle of the first reset, because the
  outputs are unknown before the first clock edge).
* Out of reset the control outputs are never unknown.
* An egress beat and its sideband stay unchanged until accepted.
* ``o_eg_tkeep`` is all ones except on the last beat, where it is a contiguous
  low mask. ``o_eg_tuser`` is constant over a packet, and ``o_eg_tdest`` is
  the port of the queue's egress class.
* The beats of one port form whole packets, and the packets of one queue leave
  in ingress order with their bytes unchanged.
* The beats sent to a port never exceed its initial credit plus the credits
  returned.
* ``o_pfc_xoff`` is low for every lossy class from 16 cycles after a commit,
  and follows the model's crossings of XOFF and XON within the windows above.
* Flop registers answer with no wait state, and table accesses within 16 cycles
  outside initialization and refresh.
* The DRAM master keeps every valid low while spill is disabled, which
  includes the time before ``INIT_DONE``.
* Every burst is INCR with eight beats of 64 bytes at a 512-byte aligned
  address that does not cross 4 KB, and ``o_axi_wstrb`` is all ones.
* W beats follow the AW order, none is presented before its AW (the same cycle
  is allowed), and ``o_axi_wlast`` is on the eighth beat.
* Write IDs are 0 to 31 for spill bursts and 64 for ring writes, read IDs 0 to
  63 for refill and 64 for ring reads. No ID is reused while its burst is
  outstanding, so at most 32 spill writes, one ring write, 64 refill reads and
  one ring read are outstanding.
* Spill bursts stay within the data blocks and ring bursts within the ring, at
  a multiple of 512 bytes, and a ring write carries only indices of data
  blocks.
* The four bursts of a block are written at offsets 0, 512, 1,024 and 1,536 in
  that order, and a block is not written again before all four of its bursts
  were read.
* A block is read only after its four write responses have returned, never
  after a failed write, and never after its segment was abandoned. Its bursts
  are read in order, and burst 0 may be read once more, under the same tag,
  after a failed header.
* No lossless packet is written to DRAM, and no packet of a class that was
  lossless in every configuration from its last ingress beat to its write.
* ``o_axi_bready`` is high from the read of ``INIT_DONE`` on until the next
  reset.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Points
   * - ingress
     - length (below 64, 64, 65 and 66, 67 to 128, 129, 130 to 1,500, 1,501
       to 9,215, 9,216, above 9,216) crossed with TLAST early, exact and late,
       ports 0 to 5 and 6 or 7, priorities, back-to-back packets
   * - egress
     - port crossed with interleaving with another port's packet, mark, err,
       a beat held by ``i_eg_tready``, packets of 1, 2, 3 to 71 and 72 beats
   * - decisions
     - the model's count of each drop reason, of marks and of either outcomes,
       printed at the end of each test. static_threshold_drop fails without a
       threshold drop, guarantee_under_aggressor without a pool drop and
       wred_ecn without a WRED drop or a mark

Coverage
--------

``make coverage`` builds the top-level testbench and the unit testbenches in
Verilator with line and user coverage, runs every line of
``dv/coverage/tests.txt`` (a testbench, a test, a seed and any plusargs),
``JOBS`` at a time, and merges the coverage files of the runs. Each run starts
the design from random values seeded by the run's seed
(``+verilator+rand+reset+2``), which stands in for the random two-state start
of the test target. Only points in files under ``rtl/`` are counted.

A line is covered when a block that contains it has run at least once. A branch
is one arm of an ``if`` or ``case``, and it is covered when it has been taken
at least once. The target is 90% for lines and for branches, measured over the
whole design. The target fails when either figure is below 90%, when a test
fails, when a tool or file is missing, or when a line of the coverage report
cannot be read.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Output
     - Contents
   * - ``build/coverage/summary.txt``
     - lines and branches per file and in total, every cover point hit or
       missed, build and run times
   * - ``build/coverage/annotated/``
     - every source file under ``rtl/`` with the count of each line
   * - ``build/coverage/rtl.info``
     - the counted points as an lcov record
   * - ``build/coverage/run/``
     - one folder per run with its log and coverage file

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its kind
(``file`` with a pattern, ``module`` with a module name, or ``lines`` with
``file:first-last``) and its reason. The cover points counted are the bins of
the ingress and egress covergroups of the testbench and the ``cover property``
statements of the design. The decision counts of the reference model are
printed by each test and are not part of this figure.

The four-state runs and the runs that override a parameter are not in the
coverage list, because the coverage build is two-state and built once per
testbench. The admission and statistics unit testbenches are not run either.
Under Verilator the admission testbench takes about 13 minutes to compile,
because its tasks are inlined into one initial block, and the statistics runs
did not finish within 3 minutes. Both units are covered by the top-level tests
instead.

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Finding
     - Covered by
     - Status
   * - R1
     - counters_64_65_66, release_latency, line_rate_64 to 66
     - written. The spill part waits for spill
   * - R2
     - partial_block_flush
     - passes
   * - R3
     - lossy_to_lossless_commit
     - passes
   * - R5
     - header_read_error
     - passes
   * - R7
     - incast_then_steady
     - passes at 18 Gb/s, fails at 24 Gb/s
   * - R9
     - spill_100g_500ns, spill_25g_no_gap
     - pass
   * - R12
     - dram_pool_return, dram_pool_empty
     - pass
   * - R4
     - lossless multicast incast
     - not yet written (unicast incast is incast_lossless)
   * - R6, R10
     - cell buffer unit test, synthesis timing
     - outside this testbench
   * - R8
     - counters_64_65_66 and every quiescent point; spill_refill_mixed
     - passes, with the refill transitions
   * - R11
     - reset_mid_traffic
     - written
   * - S1
     - refill_pool_deadlock
     - passes
   * - S3
     - partial_block_flush
     - passes
   * - S6
     - bresp_stale_block
     - passes
   * - S2
     - xoff_xon; admission unit test xon_after_headroom
     - written, without the pause path
   * - S4
     - jumbo_exact_fit, static_threshold_drop; admission unit test
       buffer_overcommit
     - written
   * - S5
     - incast_lossless; admission unit test headroom_65b
     - written
   * - D1, D2, D3
     - line_rate_64 to 66; dequeue unit tests single, burst64, agg64, agg129;
       scheduler unit test port_rate4
     - written
   * - M1
     - header_read_error_mid_spill
     - passes
   * - M2
     - queue manager unit test same_queue; line_rate_64 (on-chip enqueue);
       spill_refill_mixed and respill_during_refill (refill appends to an
       empty H)
     - pass

Tests not yet written or not in the list
----------------------------------------

The tests below are not yet written, or are written and listed in
``dv/tests/known_failures.txt`` until their feature lands. The review findings
R2 and R3 are covered by partial_block_flush and lossy_to_lossless_commit, and
the test for R4 will be mcast_lossless_incast.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - multicast replication, copies to a lossless and a spilling class
     - multicast is not built. Until it is, multicast packets are discarded and
       only ``MCAST_DISCARD_CNT`` can be checked
   * - incast_then_steady at 24 Gb/s (written)
     - in the test list as a known failure, with the reason given in
       ``dv/tests/known_failures.txt``
   * - lossless multicast incast
     - multicast is not built
   * - dynamic-threshold settling within 1% of the formula
     - needs long runs with steady overload per pool
   * - stats_counters (written)
     - in the test list as a known failure until the statistics land. It checks
       ``STATS_PKTS`` and ``STATS_BYTES`` against the egress record and
       ``STATS_DROPS`` and ``STATS_MARKS`` against the model. The registers
       read 0 now
   * - watermarks (``POOL_WMARK``, ``STATS_WMARK``)
     - counters land last
