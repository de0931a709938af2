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
   * - line-rate tests with spill
     - ``dv/tb/sht_tb_rate_pkg.sv``
     - line-rate load on ports 0 to 4 beside spilling queues of port 5, checks
       of spill and refill in every slice of the window
   * - multicast tests
     - ``dv/tb/sht_tb_mcast_pkg.sv``
     - group tables set through the registers with a mirror of the active
       bank, multicast mixed with unicast, per-queue statistics, the rate
       measurement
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
a COMMIT that completes in cycle t makes a new configuration active from cycle
t + 1. A decision takes every field from the configuration active in its
cycle, so a decision in t uses the old one and a decision in t + 1 the new
one. Only when ``QSTAT`` reads leave its cycle open does a decision try the
configuration of each cycle of its window.

A commit that makes a class lossless is checked against ``o_pfc_xoff``. When
the cells of the class that no launch, spill or early TLAST correction can
release already reach its ``ICLASS_XOFF``, XOFF must rise within
``XOFF_LAT_MAX`` cycles of the commit's first active cycle.

A multicast packet becomes one copy for each ``VALID`` entry of its group in
the active configuration of the cycle f of its first beat, in entry order, and
each copy is a request with its own queue. A group with no ``VALID`` entry
counts in ``MCAST_DISCARD_CNT`` and takes one decision slot. The model keeps
the earliest and latest cycle of each decision by the decision cycles of the
specification, with d = ``UCAST_DEC_OFFSET`` for unicast and
``MCAST_DEC_OFFSET`` for multicast. The earliest is max(f + d, earliest cycle
of the decision ahead + 1). The latest is max(f + d, latest cycle of the
decision ahead + 1), plus one cycle for each read of the ``QSTAT`` window that
completed from cycle f - 1 on.

A decision is observed at the ports only. A packet that leaves was admitted. A
packet that never leaves was dropped, which is known once a later packet of
the same queue has left or the test has drained. The mark comes from
``o_eg_tuser``.

Launches are not visible at the ports, so the model bounds every launch from
the egress stream. A launch comes after the packet's last ingress beat and at
least ``LAUNCH_EG_MIN`` (9) cycles before its first egress beat, so its release
is certain for a decision in cycle t when its first egress beat came in cycle
t or earlier. Packets start on the egress stream in launch order. A packet that
starts more than ``LAUNCH_EG_MAX`` (13) cycles after the last beat of every
packet that started before it, with ``i_eg_tready`` high from that beat on, was
launched no earlier than 13 cycles before its first beat, and so was every
packet that starts after it. The same bound holds at the current cycle for the
packets that have not started. A release is possible when its launch can fall
in cycles t - 7 to t - 1 within these bounds, the port's credits and its
packets' order. The last cycle of a multicast copy's window takes the place of
t here. The model computes the decision with the certain releases only and
with all possible ones. When the two agree, the decision is checked exactly.
When they differ, either outcome is accepted, the model follows the design,
and a charge that cannot be told apart (minimum against pool, or shared
against headroom) marks the counters it touches as unsettled until they drain
to zero. A wrong launch bound in the design therefore shows as a decision
mismatch, which is reported with the packet, the copy, its decision cycles
and the number of releases in its window.

An early TLAST correction is possible for decisions from the cycle after the
TLAST beat, and certain from the cycle of the first egress beat of any copy of
the packet or of the first DRAM write beat that carries its first cell. At a
quiescent point it is taken as made 24 cycles after the last beat. The
correction of a multicast packet is applied once all its copies are decided,
so its own copies never see it.

Queue, pool and descriptor counters are charged per admitted copy. The class
counters are charged once, by the first admitted copy and with that copy's
charge, and released by the last admitted copy to be launched or popped by the
spill engine. In the view with every possible release, a copy frees the class
only when every other copy still held is in the same view. A correction
releases u cells per admitted copy from the queue and its charge, and u once
from the class. A popped copy frees its descriptor and its class at the pop and
moves to the DRAM counts, but it stays charged to its queue and to its minimum
or pool until the spill engine reads its cells. The DRAM slave gives the model
one read event per written block, with the cells of each copy in it, and the
event is certain for decisions from the cycle of the AW handshake of the
block's first burst. Until then the view with every possible release takes the
copy's unread cells as released. The rest of a packet split across blocks
therefore stays on ``QSTAT_ONCHIP`` and ``POOL_USED`` until its later block.
Cells of an abandoned segment are released with the loss of their copies, and
a refilled copy has read every cell before it lands. ``FREE_CELLS`` must equal
65,536 less the cells held on chip by the counters, where a queued copy holds
every cell and a popped copy its unread ones, and the cells of a multicast
packet count once.

A packet number leaves once per admitted copy. A copy is matched to the first
copy of that number on the queue given in ``o_eg_tuser`` that has not yet
left, so copies of one queue are taken in entry order. A copy on a queue
outside the group, or more copies on a queue than the group names, is an
error. Queue order is checked per copy on the copy's queue, and a copy that
never leaves while later packets of its queue do was dropped.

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
launch comes at least ``LAUNCH_EG_MIN`` cycles before its first egress beat and
no earlier than its launch floor. The floor is ``CREDIT_LAT`` cycles after the
credit return with which the port's returned credits, plus
``PORT_CREDIT_INIT``, first cover the beats of the port's packets up to and
including this one, less four cycles of margin. It is never earlier than 4,096
cycles before the first egress beat, which matters only where a test sets the
credits so high that they bound nothing. A queue is certainly backlogged in a cycle
when its packets enqueued by then outnumber those whose floor has passed. A
class or port is certainly backlogged when one of its queues is. The model
learns a packet only when it leaves, so a check waits until the packets queued
at the end of its span have left: 20,000 cycles where queues are short, and
the drain at the end of the test where the egress stream is throttled or the
queues are deep.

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
   * - strict precedence from a commit
     - As strict precedence, for the packets whose launch floor is at or after
       cycle t + 2 of a commit in cycle t, with no allowance. A commit drops
       every candidate and held selection, and only a launch in cycle t + 1
       may come from a selection made under the old modes
   * - strict ports
     - With the egress stream the bottleneck, packets start on it in launch
       order. While a backlogged strict port waits, at most one packet of a
       lower port is launched, and only when the egress window holds at most
       ``EG_PASS_BEATS`` (8) beats with it. Between two consecutive packets of
       the strict port, while it is certainly backlogged from the launch floor
       of the first to the first beat of the second, at most one lower packet
       may start and none of more than 8 beats. A lone packet of an idle
       strict port may follow, from the cycle it is certainly in H to its
       first beat, at most ``EG_WINDOW_BEATS`` + 71 + ``EG_PASS_BEATS`` (95)
       beats of lower ports
   * - shaper rate
     - For every distinct 200,000-cycle window, the bytes of a certainly
       backlogged class or port must be within 1% of its ``CIR`` or ``PIR``
       times the window. The test states which pass applies
   * - shaper bound
     - In the span of the rate check, for every run of consecutive packets of
       the class or port, the bytes must not exceed the rate times the cycles
       from the launch floor of the first packet to ``LAUNCH_EG_MIN`` cycles
       before the first beat of the last, plus the burst (``CBS`` or ``PBS``)
       and the largest packet of the span
   * - pause
     - With ``i_pfc_pause[e]`` high from cycle r to cycle f - 1, no packet of
       lossless class e may have its launch floor at or after r + 2 and its
       first egress beat by f + 2

A test whose ranges and modes change at every commit also hands the model every
egress beat. A launch needs room in the egress window and packets start on the
stream in launch order, so fewer than ``EG_WINDOW_BEATS`` beats of other packets
are sent between a launch and its packet's first beat. The model therefore
takes the beat 18 places before a first beat (two places of margin) as a
further bound on the launch, for the checks below only. A launch in cycle L was
selected under the configuration of cycle L - 1, and a packet is judged against
every configuration that may have governed its launch.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - ranges
     - A packet fails when its queue was outside every range in each
       configuration that may have governed its launch
   * - strict precedence by configuration
     - As strict precedence, for the packets whose launch certainly fell under
       one configuration, with the ranges and modes of that configuration. A
       class is backlogged while a queue of its range is, and the allowance
       starts again in each configuration, because a commit drops every
       candidate and held selection
   * - deficits
     - Every queue has one deficit D, 0 after reset and kept by a commit. D
       never falls below 0, since a weighted queue is selected only when D
       covers its head packet, and a quantum is added only to a queue that does
       not cover, so D then stays below the queue's largest packet plus the
       quantum. Strict queues and queues outside every range get no quantum and
       are not charged, and a queue that may have emptied may have lost its
       deficit. The weighted queues of a class that are certainly backlogged
       through a whole configuration are passed by one pointer, so each gets r
       or r + 1 quanta in it for a common r, less one for each of its launches
       and one more in case the round goes on without a queue that waits for
       its ``RELAUNCH_GAP``. The last quantum of a configuration may be the next
       one's ``QUANTUM``. The model follows D of every queue as an interval
       through the configurations, with each launch counted in every
       configuration that may have governed it. A class fails when its queues
       admit no common r, and a queue fails when no D is left for it

The deficit check is weak where a class sends few packets in a configuration,
which is the case at a commit every 2,000 cycles. On a scratch copy of the
model that took the quantum of every third queue as a quarter of its value,
sched_range_churn at seed 1 failed in one of 917 class configurations.

Counters are compared at quiescent points, where no beat has moved on ingress
or egress for at least 100 cycles and every MAC is empty. Every launched packet
has then left, so a packet still held was not launched in any earlier window.
When no port has its credits withheld and ``i_eg_tready`` is not held low,
every admitted packet has left as well, and the packets not seen are taken as
dropped. The test then reads
``QSTAT_ONCHIP`` and ``QSTAT_MIN`` of every configured queue, ``POOL_USED``,
``ICLASS_USAGE``, ``DESC_USED``, ``FREE_CELLS``, the error counters and
``o_pfc_xoff``. Expected values are taken before the first read, and the check
fails if traffic moves during the reads.

When every port is free, the check is made at a drained point and also covers
the statistics. Every test ends at such a point. For every queue with at least
one decision since reset, ``STATS_PKTS`` and ``STATS_BYTES`` are compared with
the packets and bytes seen on the egress stream, ``STATS_DROPS`` and
``STATS_MARKS`` with the model's decisions and lost packets, and
``STATS_WMARK`` with a range from the model. ``POOL_WMARK`` of every pool is
compared in the same way. Queues without a decision are not read, to keep the
APB time of the check short. Tests that read the statistics themselves keep
their own checks.

A watermark is checked against the highest sum of the charges that are
certainly counted and the highest sum of those that may be counted, taken over
the cycles since the previous read. The table gives the span of one admitted
copy. The earliest launch is the later of the launch floor and the credit
return that brings the port's credits up to the beats of every packet launched
on it so far, with the largest ``PORT_CREDIT_INIT`` of the run. The latest
launch is ``LAUNCH_EG_MIN`` cycles before the first egress beat.

.. list-table:: Watermark spans of an admitted copy
   :header-rows: 1
   :widths: 22 39 39

   * - Copy
     - Certainly counted
     - Possibly counted
   * - launched from the buffer
     - received cells, from the decision window's last cycle + ``ADM_LAT`` to
       the cycle before the earliest launch
     - declared cells, from the first decision cycle to the latest launch +
       ``REL_LAT_MAX`` + 4
   * - spilled and refilled
     - received cells, from the decision window's last cycle + ``ADM_LAT`` to
       its pop floor, and for the queue again from its last landing + 4 to the
       cycle before the earliest launch
     - as above for the queue, and up to the spill bound + ``REL_LAT_MAX`` + 4
       for the pool
   * - lost with an abandoned segment
     - received cells, from the decision window's last cycle + ``ADM_LAT`` to
       its last ingress beat
     - up to the last abandon of its queue + ``REL_LAT_MAX`` + 4

A copy is popped after it is enqueued, so after its last ingress beat. The
spill engine works one queue and one block at a time and pops a packet in the
turn of the block that holds its first cell, so a copy is also popped after
every packet whose first cell is in a block that was decoded before the first
write burst of its own block was presented. The pop floor is the later of the
copy's last ingress beat and the last ingress beat of every such packet. With
the floor, a reading of ``POOL_WMARK`` lowered to three quarters of its value
was caught at every spill phase of spill_refill_mixed, where the lower bound of
the 3,724-cell reading rose from 54 to 3,216 cells.

A queue that had a copy written to DRAM adds 128 cells to its upper bound for
the reservations of 16 refill bursts of 8 cells. A copy whose pool depends on
the side of a commit or on releases in its window may be counted in every pool
it could take and is certainly counted in none. The read must lie in the
range, and never below the usage at the read. A read restarts the range from
the usage of its cycle, which is exact at a drained point, and a reset restarts
it from 0.

DRAM slave and migration
------------------------

Migration is seen by the testbench on the AXI bus only. The DRAM slave keeps
what each spill burst writes and decodes a block when its fourth burst has been
written. The header and the 31 slot entries are checked against the block
format, slots past ``COUNT`` must be zero, and every cell is matched against
the packet pattern. The slot entry of each cell must carry the packet's
``EOP``, ``LAST_BYTES``, ``ERR`` and ingress class.

Every header names the block four places later in its segment, and only the
four blocks allocated when a segment starts are named by no header. A unicast
packet starting in a block names the block's queue. Otherwise the candidates
are the queues that have had spill enabled, that hold an unsent, unspilled
copy of every packet starting in the block, whose last spilled packet is not
newer than those, that hold no admitted copy between two packets that follow
each other in the block, and whose unfinished packet, if any, the block's
first slot continues. A single candidate owns the block. A block that starts a
segment and holds only multicast copies can fit two candidates, for example
when one packet starts segments on two queues at once, or when one copy spills
and the other stays in H. A header whose block has not yet been read back
names a block of the same queue, because the segment cannot have drained, so
such a name settles a block with several candidates.

A block with several candidates that no header names, that starts with a
packet and ends with the end of one, is left undecided. The model hears of its
spills and of its landed bursts only once its queue is known, and then at the
cycles at which they were seen on the bus. A candidate is struck when any of
these is seen:

* its copy of one of the block's packets starts on egress before the block's
  cells of that packet have all been read back,
* its copy of one of the block's packets is in a block of certain queue,
* the first read of the block comes before that of an earlier written block of
  the candidate that has not been read, since a queue has one segment at a time
  and reads its blocks in the order written,
* a block of the candidate, of certain queue and written later, is read first.

A block named by the undecided block's header, or naming it, shares its queue
while the naming block is unread. When one candidate is left, it owns the block
and the block's copies are judged as certain, and when none is left the test
fails. When a copy of the block leaves after those cells were read back, or a
counter check comes first, or the block is written again, the block is given to
that queue (or the first candidate), and every copy of its packets is taken as
unsure. Any other block with several candidates is given to the queue whose
header named it, else to the first candidate, and is taken as unsure in the
same way. An unsure copy counts in no certain watermark span and in its widest
possible one. A name from a block already read back is only a preference,
because the blocks allocated ahead by an ended segment return to the free list
and can start another queue's segment. The migration summary of a test prints
the blocks left undecided, those decided from the bus and those guessed.

A spilled copy that leaves short of its cells takes the landed cells of a
sibling still held, with their counters. A group that names a spilling queue
twice is not judged. Its two copies are queued back to back, and when the
queue starts to spill between them only the second reaches DRAM, which the bus
does not show.

The first cell of a packet on the bus bounds its spill pop, which came at or
before that write beat. The slave reports the pop to the model with that bound
and the block's queue,
and reports the cells of each refill burst to the model when its last beat has
arrived. A packet that leaves the block before all its cells were read back is
an error. The model takes the copy of the block's queue that has not yet been
written, and the cells of a refill burst go to the copy of the block's queue.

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
one maximum packet). Lost packets release their refill and DRAM cells, and
each counts once in the model's ``STATS_DROPS`` of its queue.

A block whose staging had ended may finish its writes after the abandon. A
block of the queue whose first burst was presented in or before the cycle of
the abandon belongs to the abandoned segment. The spill engine can still issue
a first burst in the two cycles after a failing write response (Errors), and
that burst can then wait in the arbiter, so a block of the queue whose first
burst is presented after the abandon (a late block) can belong to either
segment. The slave cannot see staging and places a late block by its
contents, because a segment holds consecutive packets of its queue and a new
segment starts with a packet queued after the abandon.

* A late block whose first slot continues the abandoned segment's unfinished
  packet belongs to the abandoned segment.
* A late block starts the next segment when it starts a packet while that
  packet is unfinished, when an admitted copy of the queue lies between the
  segment's last packet and its first, or, after a failing write response,
  when the last ingress beat of its first packet came after the response.
* Any other late block is undecided. A later block of the queue settles it
  as part of the abandoned segment when that block starts a packet while the
  undecided block's last packet is unfinished, or starts after an admitted
  copy of the queue while no undecided block has been read. A block that
  continues an undecided one is undecided with it. Otherwise the block stays
  undecided to the end of the test, and so does a late block whose queue was
  guessed.

The slave prints every late block with its decision and reason, and the
end-of-test summary gives the number of each kind. The packets of a block of
the abandoned segment count as lost, and its last packet may be left
unfinished without error. A refill read of a block of the abandoned segment
that is presented after the abandon is an error, because such a block is
lost and its contents must never reach H. The cycle in which ``ARVALID``
first rose is the one judged. When the failing write response comes before
the last write beat of its block, the slave learns the block's queue only
from that beat. It therefore keeps the refill reads of the last 20,000 cycles
and judges those of the queue's segment when the abandon is reported, so a
read taken in between is not missed. A refill read of any queue first
presented in the four cycles after a failing spill write response (F + 1 to
F + 4) is an error too. Both checks run in every top-level test, and can fail only where a
spill write fails.

After a failing write response, a late block of the abandoned segment that
holds a packet whose last ingress beat came after the response is an error,
since the spill engine learns of the response two cycles after it and cannot
have staged that packet by then. A late block of the next segment must have
been read back by the end of the test unless its own segment was abandoned as
well. An undecided block is judged neither way, so a design that read a late
block of the abandoned segment as the first block of the next segment would
pass there unseen.

The specification bounds a late first burst by its place among the spill
bursts (write IDs 0 to 31) first presented after the cycle F of the segment's
first failing write response: a first burst of the abandoned segment is never
later than the fourth. The slave keeps the cycle in which each spill burst was
first presented and gives every late block its place, counting its own first
burst. A late block placed in the abandoned segment by its contents, or later
by a block of the queue, fails the run when its place is above 4. A late block
past place 4 that its contents leave undecided is placed in the next segment by
the bound, and the end-of-test check then requires it to have been read back,
which a design that counts it lost with the abandoned segment never does. If
that next segment is abandoned as well before the block is read, the block is
reported as unconfirmed. A late block past place 4 whose queue is only a guess
fails the run, because its segment cannot be decided. Late blocks within place
4 that fit both segments stay undecided, because the specification allows
either there. The end-of-test summary gives the late first bursts checked, the
latest place seen, the blocks placed by the bound and the unconfirmed ones. A
time bound in cycles is not checked, because the specification gives none
while ``AWREADY`` or ``WREADY`` can be low.

bresp_late_block places no first burst of an abandoned segment after its
response at seeds 1 to 3, since all its late blocks start the next segment.
bresp_bound_place reaches the bound at seed 1, where three rounds put a first
burst of the abandoned segment at place 4, ten cycles after the response, each
with ``AWREADY`` held low until the cycle of the response. The latest places at
seeds 2 and 3 are 3 and 2. The list runs seed 1 with ``+EXPECT_PLACE=4``, so a
change that no longer reaches the bound fails there.

bresp_late_block shows late blocks of both kinds. At seeds 1 and 3 the first
burst of a block that continues the abandoned segment's unfinished packet was
presented two cycles after the failing response. On a scratch copy of the
testbench that placed blocks by the cycle of their first burst alone, both
runs failed at the queue's next block, which started a packet while that
packet was unfinished. The checks were seen to fail on a copy of the
testbench top that hands every write response to the block 200 cycles after
the slave's handshake, a deliberate test bug that stands for a spill engine
that learns of a failing response late. In bresp_late_block at seeds 1, 2 and
3, eight or nine late blocks of that copy were placed in abandoned segments,
with first bursts up to 193 cycles after the response. At seeds 1 and 3 one of
them held a packet that came in after the response and failed the check. At
seed 2 none did, and the abandon checks alone failed the run, as they did at
every seed with 26 to 28 refill reads of abandoned segments.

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

Every top-level test whose active configuration has a DRAM region ends with a
conservation check, run by the testbench after the test's own last step. The
ports are freed, the block is left to fall quiet, and every queue that ever had
spill enabled must read ``NORMAL`` with no cell in DRAM, otherwise the check
fails without adding up. The APB driver adds up every read of
``DRAM_LOST_BLOCKS``, by the test or by the check, from reset or from the last
commit that changed the region (the driver reads the counter just before such a
commit and starts again from zero after it). ``DRAM_FREE_BLOCKS`` plus that sum
must equal N, the data blocks of the region. The sum must also be at least the
blocks of abandoned segments that had no refill read presented by their
abandon, plus 128 for each failed ring burst. It may be larger, because a block
whose bursts had all been read may or may not have been committed when its
segment was abandoned. Every block whose first write burst was accepted must
have had all four accepted. For the copies, the sum of
``STATS_DROPS`` over every queue that had a request, less the model's admission
drops, gives the copies that the design counted lost. Every copy the model
admitted must have left on the egress stream, as counted by the egress
monitor, been counted lost or still be held, and the lost copies must be those
that the model counts lost by the abandon rule. With nothing held, which is
required once every port is free, ``FREE_CELLS`` must read 65,536 and
``DESC_USED`` 0. Both sums were seen to fail on a scratch copy of the
testbench, one that added one block too few from ``DRAM_LOST_BLOCKS`` and one
that missed one copy on egress, both in bresp_stale_block at seed 1.

.. list-table:: DRAM slave settings
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Effect
   * - ``latency``, ``latency_jitter``
     - cycles from AR to the first R beat, and from the last W beat to B
       while ``write_latency`` is negative, plus a random 0 to
       ``latency_jitter`` per burst (``+LATENCY=N`` in tests that read it)
   * - ``write_latency``, ``write_latency_jitter``
     - when not negative, cycles from the last W beat to B, plus a random 0
       to ``write_latency_jitter`` per burst
   * - ``bytes_per_cycle``
     - 44.5, the 25.6 GB/s of the DRAM at 575 MHz, shared by W and R beats
       (``+DRAM_GBPS=N`` sets another peak in any test). When W and R beats
       both wait, each gets half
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
   * - ``fail_header_queue``
     - with ``fail_header``, the failures start only on a first read of a
       header of this queue
   * - ``hold_reread``, ``release_reread``
     - the next read once more of a failed header keeps its data until
       ``release_reread`` gives it a cycle from which it returns
   * - ``fail_ring_writes``, ``fail_ring_reads``
     - SLVERR on the next n ring writes, or on every beat of the next n ring
       reads. The indices they carry are recorded, and a later spill write to
       one of those blocks is an error
   * - ``fail_data_beats``
     - SLVERR on one random beat of each of the next n refill reads of bursts 1
       to 3
   * - ``fail_queue``, ``fail_queue_writes``
     - SLVERR on the next n write responses of spill bursts of a block that
       the queue is writing, known from the block's own header once decoded
       and before that from the header four blocks back in its segment.
       Blocks already failed or abandoned are passed over. At each failing
       response the slave prints how many refill reads of that queue are in
       flight and whether one is presented on AR
   * - ``fail_queue_next``
     - queues whose next aimable write response fails in turn, one each,
       once ``fail_queue_writes`` is used up
   * - ``fail_on_waiting_read``
     - with ``fail_queue``, ``ARREADY`` is held low for up to 64 cycles while
       a refill read of that queue is presented, and a ready write response
       of the queue's spill bursts is failed in one of those cycles, so the
       read is waiting when the response fails
   * - ``fail_on_held_write``, ``held_write_cycles``
     - with ``fail_queue``, ``AWREADY`` is held low while the last burst of a
       block of that queue is presented, and after ``held_write_cycles`` a
       ready write response of the queue's spill bursts is failed. The hold
       ends with the failure, or 64 cycles later when no response of the
       queue is ready, so that the queue's next first burst can wait behind
       the held one and be presented after the failing response
   * - ``ar_held``, ``ar_release_at``
     - ``ARREADY`` low from the cycle ``ar_held`` is set until cycle
       ``ar_release_at``
   * - ``hold_first_bursts``
     - ``AWREADY`` held low (``aw_held``) from the first cycle in which a
       spill burst at the start of a block is presented, until
       ``aw_release_at``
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
``+TIMEOUT=N``), and a test may end the run at once with its reason, which
counts as an error (refill_many_queues does when refill stops). An assertion
of the design that fails also makes the simulator exit with status 1, even
where the testbench prints ``PASS``. ``+CYCLES=N`` sets the measurement window of the line-rate
tests, and ``+TEST=line_rate +SIZE=N`` runs one at any packet size (0 for the
random mix). ``+SEED=N`` reseeds the testbench's random numbers.
``+UNICAST_ONLY`` makes a multicast test send each multicast packet as one
unicast packet to a random member of its group, which runs the test's setup,
traffic and checks on a design without replication.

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
       probes (1 to 6 cycles) are accepted either way by the test and their
       outcome is printed. The model checks all of them exactly, because the
       freeing packet's first egress beat comes before each probe's decision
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
   * - throughput after an egress stall
     - line_rate_stall_129, line_rate_stall_257
     - as the throughput row, with ``i_eg_tready`` low for the first 2,000
       cycles of traffic, so that every port enters the window with a backlog
       and serves runs of its own packets, and port 4 with a ``QUANTUM`` of
       8,192 beside 2,048 on ports 0 to 3
   * - throughput with spill running
     - line_rate_64_spill, line_rate_65_spill, line_rate_66_spill
     - as the throughput row on ports 0 to 4 while three queues of port 5
       spill and refill (see Migration tests)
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
     - reset_mid_traffic, reset_mid_spill, sched_reset, mcast_reset, and
       reset_pulse_traffic, reset_pulse_spill and reset_pulse_commit with
       one-cycle resets
     - see Reset tests
   * - registers
     - smoke, reset_mid_traffic
     - reset values, PSLVERR cases (refused writes to ``ID``, ``QSTAT``,
       ``STATS`` and the unmapped word 0x06C), byte strobes, refused COMMIT,
       transfers back to back with the wait states of their classes
   * - DWRR at the three levels
     - dwrr_shares, dwrr_shares_class, dwrr_shares_port, sched_small_quantum
     - byte shares of backlogged weighted children within 2% of their quanta
       in every 200,000-cycle window
   * - queue ranges at a commit
     - sched_range_commit
     - a queue moved between classes and a range cut while backlogged, shares
       and strict precedence from the commit, no launch outside the ranges
   * - queue ranges, modes and quanta at every commit
     - sched_range_churn
     - a commit every 2,000 cycles that redraws every range, mode and
       quantum, with each launch judged against the configurations that may
       have governed it: no launch outside every range, one deficit per queue
       kept across the commits, strict precedence, then shares on port 4
   * - strict priority
     - strict_priority, strict_priority_port, sched_mode_commit,
       sched_mode_flip, sched_range_commit
     - no launch of a lower child while a strict child is backlogged, beyond
       the held selections, and none from cycle t + 2 of the commit that made
       it strict
   * - pause gating
     - pause_gating
     - no launch of a paused lossless class from ``PAUSE_LAT`` after the pause,
       port kept at line rate, lossy class unaffected, resume
   * - shapers
     - shaper_rates, shaper_commit, shaper_enable_commit, sched_reset
     - class and port rates within 1% of ``CIR`` or ``PIR`` in every
       200,000-cycle window, new rates and enables at a commit, each launch
       against the buckets when a commit switches ``SHAPER_EN`` next to it,
       buckets restarted by reset
   * - multicast replication and accounting
     - mcast_basic, mcast_partial_drop
     - every copy decided and checked against the model, copies per queue in
       order with their own bytes, queue and mark, no copy missing or repeated,
       ``STATS_DROPS`` and ``STATS_MARKS`` per queue, class counters charged
       once, ``FREE_CELLS`` with shared cells
   * - multicast with migration
     - mcast_lossless_spilling
     - lossy copies on two ``SPILLING`` members of every group written to
       DRAM and read back whole, lossless copies never in DRAM
   * - multicast group changed at a commit
     - mcast_group_commit
     - members from the configuration of the first beat's cycle, each copy
       decided under the configuration of its own decision cycle
   * - everything at once
     - random_mix
     - see Random test
   * - multicast rate
     - mcast_rate
     - 64-byte copies paced at the line rates of ports 0 to 4 for groups of
       one, two and seven queues (groups chosen in turn so that every port
       gets copies in proportion to its rate), at least 199 Gb/s on the wire
       over 20,000 cycles after a warm-up of 5,000, as in the throughput row.
       Then packets offered back to back, accepted at one every max(c, b)
       cycles within 1% (c copies, b beats, a unicast packet counting as one
       copy), and every admitted copy leaves
   * - multicast rate with launches
     - mcast_rate_launch
     - see Multicast tests
   * - outputs in reset
     - reset_outputs, and the reset check of every test
     - see Reset tests
   * - commit in the decision cycle
     - commit_decision_cycle
     - a COMMIT write completing in cycle t changes one field, with unicast
       decisions in t - 1, t and t + 1 on three queues outside every class
       range: ``POOL_SIZE[0]`` between 0x3000 and 0 (rule 4),
       ``GLOBAL_CFG.ECN_MODE`` with a WRED profile that always hits (rule 6),
       ``CLASS_MODE[0]`` bit 7 with ``LIMIT`` 0 (rules 3 and 5),
       ``DESC_RESERVE`` between 0x1FFFF and 1,024 (rule 1) and
       ``QCFG_ADM.LIMIT`` between 0 and 0xFFFF (rule 5), each both ways. The
       first beats are placed so that the second falls in the COMMIT's setup
       cycle. ``QSTAT_ONCHIP``, ``STATS_DROPS`` and ``STATS_MARKS`` of each
       queue must show the old value's outcome in t - 1 and t and the new
       one's in t + 1, and so must the model. The queues then drain, so the
       model also judges every packet on egress
   * - ``COMMIT_DONE`` timing
     - commit_done_timing
     - six COMMITs with no class waiting on DRAM, each with a ``STATUS`` read
       taken in cycle t + 1,025, t + 1,026 or t + 1,027 of a COMMIT completing
       in t: ``COMMIT_BUSY`` 1 then 0, ``COMMIT_DONE`` 0, 0 and 1. ``o_irq``
       with only ``COMMIT_DONE`` enabled first rises in t + 1,027 (or the
       cycle after, as it follows ``IRQ_STATUS`` within one cycle)
   * - XOFF at a commit
     - xoff_lossless_commit
     - ingress class 21 with 12, 24 and 36 cells held on a queue outside every
       class range made lossless with ``ICLASS_XOFF`` 8, 24 and 100. XOFF is
       high from at most ``XOFF_LAT_MAX`` cycles after the commit's first
       active cycle when S_k >= ``ICLASS_XOFF``, stays low otherwise, and is
       low again within ``XOFF_LAT_MAX`` of the commit that makes the class
       lossy. The model times the rise too
   * - ``WATERMARK`` cause
     - watermark_commit
     - cells held in pool 0 on a queue outside every class range. The cause is
       set by an admission that brings ``POOL_USED[0]`` to ``POOL_SIZE[0]``
       and by commits that lower ``POOL_SIZE[0]`` to ``POOL_USED[0]`` or
       below, and not by a drop or by a commit that leaves the size above the
       usage
   * - several sideband errors
     - sideband_errors_once
     - packets with a length error and a port or group error, and with a port
       error and an empty group, counted once by the first of length, port and
       group in ``LEN_ERR_CNT``, ``QID_ERR_CNT`` and ``MCAST_DISCARD_CNT``
       (judged by the model), and setting only that cause in ``IRQ_STATUS``
   * - header read once more with failed data beats
     - header_reread_errors
     - one-cell packets spilled on queue 256. The first read of a block's
       burst 0 fails its header and beat 1, and the read once more fails beat
       2 only. The packet of slot 1 leaves with ``err`` set and no other
       packet does, and ``RRESP_ERR_CNT`` counts both reads
   * - scheduler scale
     - sched_1024_queues
     - line rate on every port with all 1,024 queues backlogged, every queue
       served, the queue shares of every class within 2% in every
       200,000-cycle window
   * - dynamic-threshold settling
     - dt_settle
     - one, two and four congested queues in one pool settle within 1% of the
       pool of the level that rules 4 and 5 give (see Admission tests)
   * - guarantees with multicast and spill
     - guarantee_under_aggressor_mcast_spill
     - as guarantee_under_aggressor, with multicast groups over aggressor
       queues, the guarded queue and a spilling queue, and two queues of port
       5 spilling. Every drop of the guarded queue is judged against a bound of
       its M_q at the decision
   * - lossless incast with multicast and spill
     - incast_lossless_mcast_spill
     - as incast_lossless, with a quarter of the packets sent as lossless
       multicast and two lossy queues of port 5 spilling. Class usage charged
       once per packet, no lossless copy lost, ``o_pfc_xoff`` on every
       crossing
   * - lossless multicast and the pool rule
     - incast_lossless_mcast7
     - 7-copy lossless multicast to paused egress classes with the pool sized
       by the pool rule. No lossless drop, ``o_pfc_xoff`` on every crossing
   * - abandon with a popped multicast copy
     - spill_abandon_mcast
     - a failed spill write ends the segment of one of two spilling members
       while its 144-cell copy is popped and partly written. The copies on the
       normal queue and on the other spilling queue leave whole, every cell is
       free at idle
   * - multicast decision-slot budget
     - mcast_slot_budget
     - accepted packet rates of 64-byte multicast and of a unicast mix within
       1% of the budget
   * - descriptors with lossless multicast
     - desc_exhaust_mcast
     - lossy copies fill their pool, then lossless multicast is held. No
       descriptor or headroom drop under the budget with headroom counted
       seven times

Buffer budget check
-------------------

Every top-level test ends with a read of ``BUF_STALL_CNT``, which counts the
cycles in which an ingress cell write waits at the cell buffer while fewer than
two cells are free. The model computes the totals of the buffer budget for
every configuration made active since the last reset, the reset values
included: the four ``POOL_SIZE``, ``REFILL_POOL_SIZE``, ``MIN`` + 143 for every
queue with a minimum, and every class's ``HEADROOM``. The limit is 65,536 cells
less the 174 cells of the egress window. When every total is within the limit,
the counter must read 0. A test whose configuration breaks the budget on
purpose is named, with its reason, in ``budget_broken_reason`` of
``dv/tb/sht_tb_tests_pkg.sv``. Its counter is printed and not judged. The
check fails when a named test meets the budget, and when a test that is not
named breaks it, so the list follows the configurations. The summary line of
every run gives the largest total, the counter and the cycles in which an
ingress beat was offered and refused.

A reset clears the counter and the model's configurations, so the check covers
the time from the last reset of the test, and stalls before a reset in the
middle of a test are not counted. Each configuration is judged alone. Cells
charged under a configuration and still held after a commit that lowers that
term, while another term grows, are not bounded by the check.

No test of the list breaks the budget on purpose, so ``budget_broken_reason``
names none. Read from the set-up of each test, every configuration stays
within the limit, and spill_held_budget meets it exactly. The reset values
(four pools of 12,288 cells and a refill pool of 4,096) total 53,248 cells.

budget_egress_hold meets the budget exactly with pool 0 at 64,850 cells and
pool 1 (priority 1, one packet in eight) at 512, with no minimum, no headroom
and no refill pool, so the charges never pass 65,362 cells and only the egress
window can take the cells in use past them. Every port sends unicast packets
back to back on the ingress stream, half of them 9,216 bytes and the rest of
64, 65, 129, 1,500, 1,920 or 4,000 bytes, to 16 queues of 8,000 cells each.
``i_eg_tready`` is held low for 45,000 cycles and then for four spans of
15,000 cycles, each followed by 3,000 cycles in which it is high or low at
random 40% of the time. The test reaches the 174-cell term for the following
reasons. While ``i_eg_tready`` is low nothing is sent, so ports launch until the
window holds at least ``EG_WINDOW_BEATS`` beats, and each launch releases its
copy's charges at once. A 9,216-byte packet (72 beats) launched while the window
holds 13 to 15 beats leaves it at 85 to 87 beats, close to its bound of 87.
Half of the packets are of that length, and in a release span the stream drains
the window through 16 beats one beat per cycle, so the hold that follows
freezes the window at a level of that kind. The ingress stream brings up to two
cells per cycle and no queue limit binds, so pool 0 fills about 33,000 cycles
into the first hold. A release span sends at most 6,000 cells, so the pool is
full again within about 3,000 cycles of every later hold. For most of each hold
the pool is therefore at its size, its last packets admitted into charges that
launches released, while the window stays frozen. The dequeue reads up to five
beats ahead into its skid store (see Dequeue in the microarchitecture), and a
cell is freed when it is read, so up to 10 of the 174 cells are free even with
a full window and the highest excess the test can reach is 164 cells. The test
takes the excess as 65,536 less ``FREE_CELLS`` and both ``POOL_USED``, polled
every 200 cycles while the stream is held, and prints its maximum and the
lowest ``FREE_CELLS``. It also records every cycle in which ``o_in_tready`` is
low with a beat waiting, and after the drain bounds the cells in use in each
of them by the cells of every packet that left on egress, counted from its
first ingress beat to its last egress beat, plus 144 cells for the packet being
written. A refused cycle in which that bound leaves at least two cells free
fails the test, because the buffer cannot have been the reason. With
``+OVER_BUDGET=n`` pool 0 is n cells larger, which breaks the budget on purpose.
That run is not in the list, and the end-of-test check fails it as a test that
breaks the budget without being named, while it prints ``BUF_STALL_CNT``.

Admission tests
---------------

The three admission tests below take their expected values from their own
reading of the specification, in addition to the model's checks of every
decision. With ``+NO_MCAST`` the two multicast tests send no multicast packet.
That run is not in the list, and it passes on a design that discards multicast
packets.

dt_settle congests queue 0 of ports 0 to 3, one queue per 25 Gb/s port, in
pool 0 of 8,192 cells (``+POOL_CELLS=N``) with ``DYN_THRESH`` set. Each queue is
fed 256-byte packets (4 cells) at four times its port's line rate. One, then
two, then four queues are congested, and for each count ``ALPHA`` takes the
values -2, 0, 2 and 3, set by a commit while traffic runs. After each commit
``QSTAT_ONCHIP`` is polled every 256 cycles until no queue has moved by more
than 1% of the pool (81 cells) over eight polls, and at least 3,000 cycles have
passed. Then 48 samples of every congested queue's ``QSTAT_ONCHIP`` and of
``POOL_USED[0]`` are read 20 to 80 cycles apart. Every queue sample must lie
within 1% of the pool of the expected level L, and every ``POOL_USED`` sample
within N times that of N x L for N congested queues.

L is computed with the threshold's shifts and the packet size, and every
``ALPHA`` from -8 to 7 is taken as it is. A queue holds
whole packets of n cells, so L is the largest multiple of n for which a queue
that has just sent a packet, while the other queues hold L, is admitted back to
L by rules 4 and 5. With P = N x L - n, that is P + n <= ``POOL_SIZE`` and
L <= T, where T is max(0, ``POOL_SIZE`` - P) shifted left by ``ALPHA`` or right
by -``ALPHA``. The continuous form T = aB / (1 + Na), with a = 2^``ALPHA`` and
B the pool size, is printed beside it.

.. list-table:: dt_settle, seed 1 (queue occupancy over 48 samples, in cells)
   :header-rows: 1
   :widths: 12 12 16 16 44

   * - ``ALPHA``
     - Queues
     - L
     - aB / (1 + Na)
     - Measured, lowest to highest of all queues
   * - -2
     - 1
     - 1,636
     - 1,638.4
     - 1,632 to 1,636
   * - 0
     - 1
     - 4,096
     - 4,096.0
     - 4,092 to 4,096
   * - 2
     - 1
     - 6,556
     - 6,553.6
     - 6,552 to 6,556
   * - 3
     - 1
     - 7,284
     - 7,281.8
     - 7,280 to 7,284
   * - 3
     - 2
     - 3,856
     - 3,855.1
     - 3,836 to 3,872
   * - 2
     - 2
     - 3,640
     - 3,640.9
     - 3,632 to 3,648
   * - 0
     - 2
     - 2,732
     - 2,730.7
     - 2,728 to 2,732
   * - -2
     - 2
     - 1,364
     - 1,365.3
     - 1,360 to 1,364
   * - -2
     - 4
     - 1,024
     - 1,024.0
     - 1,020 to 1,024
   * - 0
     - 4
     - 1,636
     - 1,638.4
     - 1,632 to 1,644
   * - 2
     - 4
     - 1,928
     - 1,927.5
     - 1,916 to 1,940
   * - 3
     - 4
     - 1,984
     - 1,985.9
     - 1,980 to 1,992

At ``ALPHA`` 2 and 3 with several queues, the pool total stays within a few
cells of N x L, but the queues do not share it evenly. Every cell freed goes to
whichever queue's packet arrives first, and the threshold moves by 4 or 8 cells
for every cell of the pool, so the feeds' fixed phases let one queue hold up to
32 cells more than L and another 24 cells less (seed 2). These spreads do not
grow with the pool. With a pool of 2,000 cells they reach 28 cells, beyond 1%
of that pool, and seeds 2 and 3 fail there with ``+POOL_CELLS=2000`` while the
model accepts every decision.

dt_alpha_range covers the rest of the ``ALPHA`` field on one queue outside
every class range, so nothing leaves and each level is exact. For ``ALPHA`` 4,
5, 6, 7, -7 and -8, and 3, -6 and 0 for reference, a new queue is given
``DYN_THRESH`` and pool 0 is sized to leave it 200 free cells. It is offered
230 one-cell packets back to back, and it must hold exactly the level L of one
queue (189, 194, 197, 199, 1 and 0 cells, then 178, 3 and 100) with the rest
counted in ``STATS_DROPS``. The model must reach the same level, and it judges
every decision. The queues are then given a class range and drain.

guarantee_under_aggressor_mcast_spill uses the setup of
guarantee_under_aggressor (pool 0 of 6,000 cells, ``ALPHA`` 3 on the queues of
ports 1 to 4, queue 3 with a ``MIN`` of 300 and ``ALPHA`` -6), with spill on
queues 320 and 321 of port 5, fed at 20 Gb/s from priority 6 in pool 2. Groups
1 to 3 are {64, 128, 3}, {192, 321, 256} and {72, 3}. Queue 3 receives unicast
packets at about 60% of port 0, bursts of 25 packets of 512 bytes every 8,000
cycles, and copies of groups 1 and 3. ``QSTAT_STATE`` of the spill queues is
polled every 500 cycles and must show ``SPILLING``. The test bounds M_q of
queue 3 from above in every cycle by taking every copy that left as charged to
the minimum, from its decision to its release (bounded as below). A copy of
queue 3 that never left was dropped, and the drop is an error when this bound
is below ``MIN`` at its decision. A multicast copy's decision may be held by a
``QSTAT`` poll, so it is given four cycles of slack.

incast_lossless_mcast_spill uses the setup of incast_lossless, with pool 1 of
16,000 cells and a quarter of the packets of each sender sent as multicast to
group 1 ({0, 1}, two copies on port 0) or group 3 ({3, 136, 200}). Queues 320
and 321 of port 5 spill with 20 Gb/s of lossy traffic from ingress port 0, and
DRAM must see packets written during the incast. Before the incast, port 0 is
held while six lossless packets of class 11 arrive. ``ICLASS_USAGE[11]`` must
then hold their cells once per packet with no headroom, and ``POOL_USED[1]``
once per copy held on port 0, since the copies sent on other ports release the
pool but not the class.

The XOFF timing of incast_lossless_mcast_spill is checked on every crossing by
the test, since the model times only the edges caused by exact decisions. Rule
3 never finds pool 1 full, which the test confirms with an upper bound of its
usage. Headroom is therefore charged only while S_k >= ``ICLASS_XOFF``, and
S_k does not fall while headroom is held, so S_k >= ``ICLASS_XOFF`` exactly
when S_k + H_k >= ``ICLASS_XOFF``, and S_k < ``ICLASS_XON`` exactly when
S_k + H_k < ``ICLASS_XON``. The test bounds S_k + H_k in every cycle from the
packets sent. A packet adds its cells once, between its first copy's decision
and ``ADM_LAT`` cycles later, and removes them when the launch of its last copy
is seen by admission. That launch comes after the packet's last ingress beat,
no earlier than two cycles before the credit pulse that lets the port cover the
beats of every packet sent to it up to this copy, and at least
``LAUNCH_EG_MIN`` cycles before the copy's first egress beat. Its release is
seen within ``REL_LAT_MAX``. Wherever the lower bound is at least
``ICLASS_XOFF``, ``o_pfc_xoff`` must be high within ``XOFF_LAT_MAX`` cycles,
and wherever the upper bound falls below ``ICLASS_XON`` it must be low within
``XOFF_LAT_MAX`` cycles. Every edge of ``o_pfc_xoff`` must come within
``XOFF_LAT_MAX`` + 1 cycles of a cycle in which the bounds allow it. On seed 1
with ``+NO_MCAST`` the test checked 29 XOFF and 28 XON crossings, and the
output followed the latest possible counter update within 2 cycles.

Multicast review tests
----------------------

The four tests below cover the findings X1 to X4 of the multicast review. They
take their expected values from the specification and from the model, and all
four pass on seed 1.

incast_lossless_mcast7 makes ingress class 35 (port 4, priority 3) the only
lossless class and the only class of pool 1. ``ICLASS_XOFF`` is 200 cells,
``ICLASS_XON`` 150, ``HEADROOM`` 592 (the formula at 100 Gb/s with a pause
delay of 575 cycles, ``+PAUSE_CYCLES=N``), and ``POOL_SIZE`` of pool 1 is
(200 + 144) x 7 = 2,408 cells, exactly the pool rule. Port 4 sends 64-byte
packets to groups {280, ..., 286} and {281, ..., 287}, all in egress class 3
of port 4. The peer sends at line rate, but only while the ingress stream
holds none of its packets, so it is paced by the nine-cycle decision slot, and
it stops one pause delay after XOFF. ``i_pfc_pause[35]`` is high for 6,000
cycles and low for 8,000, three times. ``LOSSLESS_DROP_CNT``,
``ICLASS_USAGE[35]`` and ``POOL_USED[1]`` are read every 500 cycles. The test
fails on a count in ``LOSSLESS_DROP_CNT``, a headroom or descriptor drop in the
model, a copy that never leaves, or a counter that differs from the model at
the end. XOFF is checked on every crossing with the bounds of
incast_lossless_mcast_spill, which hold because the pool rule keeps pool 1
from filling before S_k reaches XOFF, and at least one certain crossing is
required.

spill_abandon_mcast spills queues 256 and 257 of port 4 (``SPILL_TH`` 32,
``SPILL_EXIT`` 16, ``REFILL_TARGET`` 48) at a DRAM latency of 40 cycles
(``+LATENCY=N``). Group 1 is {256, 257, 0}, so two copies can spill and queue 0
stays ``NORMAL``. In each attempt ports 0 and 4 are held, queues 256 and 257
get 120 Gb/s of unicast packets of 64 to 1,500 bytes for 4,000 cycles, and
after 1,500 cycles one 9,216-byte packet is sent to group 1. A set delay after
its last beat, the next spill write is answered with SLVERR, which abandons the
segment of whichever queue wrote it. The test follows the cells of the two
spilled copies in order on the W channel and takes the queue of each from the
block that holds its first cell. An attempt hits when the copy of the
abandoned queue had its first cell written, so it was popped before the
abandon, and at least 32 of its 144 cells, more than one block, were never
written. Then 40 Gb/s of unicast traffic to ports 2 and 3 for 3,000 cycles
takes the freed cells, and the ports are released. The delays 180, 150, 210,
250, 120 and 90 cycles are tried in turn until two attempts hit. Every attempt
must abandon exactly one segment, the copies on queue 0 and on the spilling
queue that kept its segment must leave with every byte checked, and on a hit
the copy on the abandoned queue must never leave. The counters are compared after every
attempt, ``BRESP_ERR_CNT`` must equal the attempts, and after the final drain
``FREE_CELLS`` must be 65,536 with the migration idle state of every migration
test. ``STATS_DROPS`` of queues 256, 257 and 0 must then equal the model's count,
which is the copies dropped by admission plus the packets lost with the
segments. The test fails when no attempt hits. Staging is not visible at the
ports, so a hit shows a popped copy with cells never written, which includes
cells never staged unless the spill engine stages more than one block ahead of
its writes. With a unicast 9,216-byte packet in its place on the present
design (a trial, not in the list), delays of 120 cycles and more hit on seeds
1 and 2, and 90 cycles hit on seed 2 only.

mcast_slot_budget offers 64-byte packets back to back, with at least eight
packets waiting at the ingress driver, and counts the first beats accepted in
a 10,000-cycle window (``+CYCLES=N``) after 1,000 cycles of warm-up. The queues
have a static limit of 2,000 cells, so the excess is dropped by the threshold
and the buffer never runs out of cells. The accepted rate must lie within 1%
of the budget, above as well as below, because the specification gives the
budget as the earliest acceptance of the next first beat. The counters are
compared after each phase, and the rates are printed.

.. list-table:: mcast_slot_budget phases
   :header-rows: 1
   :widths: 40 20 20 20

   * - Traffic
     - Cycles per pattern
     - Budget (packets per cycle)
     - Budget (Mpps)
   * - multicast to {256}
     - 1
     - 1.0000
     - 575.00
   * - multicast to {256, 0}
     - 2
     - 0.5000
     - 287.50
   * - multicast to {256, ..., 262}
     - 7
     - 0.1429
     - 82.14
   * - three unicast packets to queue 264, then one multicast to {256, 0}
     - 5 for 4 packets
     - 0.8000
     - 460.00

desc_exhaust_mcast makes priority 3 of ports 1 to 4 lossless in pool 1 with
``ICLASS_XOFF`` 300, ``ICLASS_XON`` 200 and ``HEADROOM`` by the formula (364
cells at 25 Gb/s, 592 at 100 Gb/s). Pool 1 holds 4 x (300 + 144) x 7 = 12,432
cells, the headroom counted seven times is 7 x 1,684 = 11,788 cells, pools 2
and 3 and the refill pool are 0, and pool 0 of the lossy priority 0 takes the
remaining 41,316 cells. The buffer budget with each ``HEADROOM`` counted seven
times then holds with no cell to spare. Ports 0 and 1 are held and egress
classes 19 and 35 are paused. Groups {0, ..., 6} and {64, ..., 70} receive
6,202 lossy 64-byte packets (pool 0 over 7, plus 300), which fill pool 0 and
drop by ``POOL``. Ports 1 to 4 then send 64-byte multicast to groups
{280, ..., 286} and {152, ..., 158} for 20,000 cycles, with the peers of
incast_lossless_mcast7, and stop on XOFF. The counters are compared with the
model after the lossy fill and with the lossless copies held, where every
class must show XOFF, and ``DESC_USED`` is printed at both points. After the
release every lossless copy must leave, ``LOSSLESS_DROP_CNT`` must be 0, the
model must have no descriptor or headroom drop, and XOFF is checked on every
crossing of the four classes.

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
     - Credits of 65,535 beats and ``i_eg_tready`` low 75% of the time, so the
       egress stream is the bottleneck. Each judged port is one class of two
       queues with 200 packets of 64 to 512 bytes in flight each, enough to be
       shown backlogged with a launch floor 4,096 cycles before the first beat.
       Ports 0 to 3 with quanta of 500, 1,000, 2,000 and 4,000 bytes (1:2:4:8),
       then ports 4 and 1 with 3,000 and 1,000 bytes (3:1). Port shares in
       every window of the 240,000 cycles after a warm-up of 20,000, judged
       after the drain. The load runs on for 6,000 cycles after the span, so
       that its end is shown backlogged. Seeds 1 to 3
     - fails, shares 1.59, 1.53, 1.19 and 0.70 of the weights at 1:2:4:8
   * - strict_priority
     - Queues 0 and 1 of class 0 strict, queues 2 and 3 weighted. Classes 8
       and 9 of port 1 strict, classes 10 and 11 weighted. Three phases of
       30,000 cycles, each ending the feed of the highest strict child. Strict
       precedence over all phases, and the weighted children served in the last
     - fails, queue level passes, strict classes get no precedence
   * - strict_priority_port
     - Port 4 strict with 200 packets of 512 to 1,500 bytes in flight per
       queue, ports 0 to 3 weighted with packets of 4,096 to 9,216 bytes,
       credits and ``i_eg_tready`` as in dwrr_shares_port. The strict-port
       rule over 60,000 cycles with port 4 backlogged, then 30 lone packets of port 4 at intervals of 2,000 to
       3,000 cycles while it is otherwise idle. Every egress beat is logged and
       judged after the drain. Seeds 1 to 3
     - fails, lower packets of over 8 beats start between packets of port 4,
       and a lone packet waits behind up to 474 lower beats
   * - pause_gating
     - Class 2 of port 0 lossless, class 3 lossy, both paused together in
       eight rounds of 4,000 to 7,000 cycles, with port 0's credit at 80 beats.
       On every pause edge: no launch of class 2 from the rise plus
       ``PAUSE_LAT`` to the fall, port 0 drains at least 99% of its line rate
       while paused, class 3 keeps sending, class 2 sends again within 3,000
       cycles of the fall
     - passes, all 16 edges
   * - shaper_rates
     - First port 2, shaped at ``CIR`` 8 Gb/s and ``PIR`` 15 Gb/s, beside the
       unshaped ports 0, 1, 3 and 4 at 65,535 credits with 200 packets in
       flight per queue and ``i_eg_tready`` low 75% of the time, so port 2
       gets its ``CIR``. This comes first because whatever a port sends in the
       second pass is charged to its ``CIR`` bucket too, which the later
       phases leave far below zero, and the load of port 4 is on class 34
       for the same reason. Then class 32 shaped at ``CIR`` 20 Gb/s
       and ``PIR`` 50 Gb/s beside the unshaped class 33 (expects ``CIR``),
       with port 2 and the stream always ready (expects ``PIR``), and class
       32 alone (expects ``PIR``). Last, the throttled stream again with the
       other ports shaped at ``CIR`` 2 Gb/s and ``PIR`` 100 Gb/s and a
       quantum of 1,000 bytes against 8,000 for port 2, so every port is in
       the second pass and port 2 gets its ``PIR``. Each rate over a
       220,000-cycle span after a warm-up of 20,000, judged after the drain.
       Seeds 1 to 3
     - passes, every rate within 0.25% to 0.5% of its setting
   * - shaper_commit
     - Class 32 alone on port 4. Shaper turned on at ``PIR`` 30 Gb/s, given
       45 Gb/s, turned off (at least 95% of the line rate in bytes), and turned
       on at 12.5 Gb/s, each by a commit in traffic and each rate checked in
       every window after a warm-up
     - passes
   * - shaper_enable_commit
     - Port 4 alone, strict at the port, class and queue levels, with a credit
       of 72 beats and 9,216-byte packets four deep in queue 256. The test
       withholds the port's credits and returns the 72nd for each packet in a
       chosen cycle, so every packet starts on an idle egress stream. The
       shaper of port 4, or of class 32 with ``+LEVEL=class``, has ``CIR`` =
       ``PIR`` = 1 byte per cycle and bursts of 1,000 bytes. Each of 12 rounds
       commits ``SHAPER_EN`` 1 with the next packet allowed from 2 cycles
       before to 3 cycles after t + 1, sends two packets at random times,
       commits ``SHAPER_EN`` 0 in the same way once the buckets are back at
       zero, commits 1 again 800 to 12,000 cycles later with a packet allowed
       1 to 400 cycles after t + 1, and ends once the buckets are full. The
       enabling commit has its packet allowed in t + 1 in rounds 0 and 2 of
       every four, the disabling one in rounds 1 and 2. Every packet is
       judged as below, and fewer than a quarter of the commits of either kind
       with a launch certainly in t + 1 fail the run. Seeds 1 to 3 at both
       levels
     - passes at both levels, with a launch in t + 1 in six rounds of each
       kind. A packet allowed 1 to 3 cycles after t + 1
       starts about 50 cycles after t + 1
   * - sched_mode_commit
     - Queues 0 to 3 of class 0 and classes 8 to 11 with quanta of 250, 500,
       750 and 1,000 bytes and packets of 64 to 512 bytes, then queue 3 and
       class 11 made strict, then the quanta reversed, each by a commit in
       traffic. Shares before and after, strict precedence between
     - fails, shares and the strict queue pass, the class made strict gets no
       precedence
   * - sched_mode_flip
     - Queues 0 to 3 of class 0 (port 0) and of class 39 (port 4), weighted
       with packets of 64 to 512 bytes. One commit makes queues 1 and 2 of both
       classes strict while all are backlogged, and strict precedence is
       judged from cycle t + 2 of the commit with no allowance over 30,000
       cycles. The next commit makes them weighted again with quanta of 500,
       1,000, 250 and 750 bytes, and the shares are judged in every window
       from cycle t + 1. Seeds 1 and 2
     - fails, 22 launches of lower queues of class 39 in the 260 cycles after
       the commit, shares pass
   * - sched_range_commit
     - Weighted classes 32, 33 and 34 of port 4 with class quanta of 3,000,
       2,000 and 4,000 bytes, 40 packets of 64 to 512 bytes in flight on each
       fed queue. Queue 263, strict, is last in class 32 and starves queues
       256 to 258 (quanta 1,000, 2,000 and 3,000). With every queue
       backlogged, one commit moves queue 263 to the start of class 33's range
       (queues 264 to 267 behind it) and cuts class 34 from queues 272 to 279
       to 272 to 275 (quanta 500 to 2,000). From cycle t + 1 of the commit,
       over 220,000 cycles: class shares of port 4 and queue shares of classes
       32 and 34 in every window, no launch of queues 264 to 267 from cycle
       t + 2 while queue 263 is backlogged, and no launch of queues 276 to
       279 until a second commit gives class 34 its range back, after which
       they drain. Seeds 1 to 3
     - passes at seeds 1 to 3, class shares 0.998 to 1.001 of their weights,
       queue shares 0.995 to 1.006, 3,388 to 3,456 launches judged against
       queue 263's precedence, no launch outside the ranges
   * - sched_range_churn
     - Queues 0 to 199 kept backlogged with 6 to 15 packets of 64 to 3,000
       bytes each, pool 0 at 60,000 cells and the other pools 0, each port's
       credit drawn from 72 to 400 beats. A commit every 2,000 cycles redraws
       the configuration: every egress class takes a run of 0 to 4 queues,
       with gaps of 1 to 3 queues between runs, so queues move between
       classes and ports and some wait outside every range. ``STRICT`` (15%)
       and ``QUANTUM`` (0 in 10%, 64 to 512 bytes in 45%, 513 to 4,096 in 45%)
       are drawn for every queue in a range, every class and every port. The
       egress stream is throttled in phases of two commits, with
       ``i_eg_tready`` low in 0, 25, 50, 75 or 90% of cycles. After 40
       commits a last configuration holds every queue, all weighted with
       quanta of 256 to 1,024 bytes, and new packets are of 64 to 512 bytes.
       The queues of port 4 are left to empty, which clears their deficits,
       and are then fed again. Checks over the churn: ranges, deficits and
       strict precedence by configuration (see Scheduler bookkeeping). Then
       the class shares of port 4 and the queue shares of its eight classes
       in every window of the 220,000 cycles after a warm-up of 20,000. The other
       ports send too few bytes per child in a window to judge a share within
       2%. ``+COMMITS=N`` sets the commits of the churn and ``+STEADY=0``
       leaves out the share windows. Seeds 1 to 3
     - fails at seeds 1 to 3 on the design's assertions, ``a_round_covers``
       first at cycle 8,981 at seed 1 and ``a_def_write_apart`` at 16,526
       and 14,478 at seeds 2 and 3. The checks at the ports pass: about
       37,000 packets against the ranges of their launch, 893 to 917 class
       configurations in the deficit check, 598 to 840 launches for strict
       precedence, and every share window of port 4
   * - sched_small_quantum
     - Queue quanta of 64, 128 and 256 bytes on port 0 and class quanta of 100,
       200 and 300 bytes on port 4, with packets of 64 to 1,500 bytes. Queue
       and class shares in every window
     - passes
   * - sched_1024_queues
     - All 1,024 queues in the 48 classes, spread over the ports in proportion
       to their line rates (122 on each 25 Gb/s port, 488 on port 4, 48 on port
       5, 6 to 61 per class, the order of the ports' ranges picked by the
       seed), 8 to 12 packets of 96 bytes in flight each and a quantum of 96
       bytes, so every round is exact and every queue sends about 77 packets
       in a window. Every port at 99.5% of its line rate or
       more over 240,000 cycles, every queue served and certainly backlogged
       through them, and the queue shares of all 48 classes in every window,
       judged after the drain. Seeds 1 and 2
     - passes, shares 0.987 to 1.013 of their weights, every port at its line
       rate
   * - sched_reset
     - Class 8 strict, classes 9 and 10 weighted, class 32 shaped at ``PIR``
       10 Gb/s with a burst of 4,000,000 bytes and idle for 100,000 cycles
       before reset in traffic, with accesses in the first cycle after reset.
       After the new commit, class 32 sends no more than its rate allows from
       the commit on, plus one packet, and class 8 keeps strict precedence
     - fails, the shaper bound after reset passes, the strict class gets no
       precedence

shaper_enable_commit follows the buckets of the shaper it switches in 8.16
fixed point from the commit that sets its rates. Every cycle a bucket gains its
rate and is capped, and a launch in cycle L takes its bytes off the values
from L + 2 on when the configuration of L - 1 has the shaper enabled, since a
packet launched in t + 1 was selected in t. A launch in L is allowed from the
cycle in which the 72nd credit counts (``CREDIT_LAT`` after its return), two
cycles after the last launch (three with the port shaper enabled) and, where
both L - 1 and L have the shaper enabled, with the buckets of L - 1
non-negative. It must come by the first cycle in which, in addition, the
buckets are non-negative where either cycle has the shaper enabled and the
port holds a selection. The port holds one 8 cycles after its last launch or
after the packet is certainly in H, and a class shaper 8 cycles after its
buckets turn non-negative, the wait that Deficit round robin gives for a
port's next selection. The specification gives no time for the selection
after a commit, so a launch from t + 1 of a commit that came after the port's
last launch has no latest cycle. A first beat in cycle F leaves the launch
cycles F - 13 to F - 9 open, and every history the judge keeps goes on from
each of them that it allows. After a failure the three packets before it are
judged again with every launch next to a commit charged in a lower bucket and
not in an upper one, so that one charge does not fail the packets after it
too. ``+TRACE`` prints the open launch cycles and buckets of every packet.

The scheduler unit test ``mode_flip_quantum`` (``make test UNIT=sched
TEST=mode_flip_quantum``) gives each class four backlogged queues, the odd ones
with quanta of 1,000 to 4,000 bytes and the even ones with quanta of 9,216 to
40,000 bytes, packets of 64 to 8,192 bytes and three commits 1,500 cycles
apart. The first makes the odd queues strict, the second gives them quanta of
9,216 to 40,000 bytes while they stay strict, and the third makes them weighted
again. A queue passed over with a small quantum thus comes back with a big
one, after its head has changed while it was strict. Every launch is checked
against the testbench's deficit round robin, with every queue backlogged, over
12,000 cycles. A selection under way at a commit may have added the old or
the new quantum to the queues it passed, and the model tries both. The test
passes at seeds 1 to 4. On a copy of the RTL whose queue level keeps a
queue's known flag when its ``STRICT`` flips at a commit, it fails at seeds 1
to 4 (at seed 1, cycle 8,104, class 1 launched queue 5 where the specification
selects queue 6).

The scheduler unit test ``range_commit`` (``make test UNIT=sched
TEST=range_commit``) keeps queues 0 to 199 backlogged with up to 15 packets of
64 to 3,000 bytes, whatever their class. Every class has a run of 0 to 4 queues,
placed in a random class order with gaps, so most commits move queues between
classes and some cut a range to zero at a random ``QBASE``. ``STRICT`` and
``QUANTUM`` (0 included, otherwise at least 3,000 bytes) are random at the
queue, class and port levels, credits are 72 to 400 beats and the egress
stream is throttled in phases of 1,000 cycles. A commit every 2,000 to 4,000
cycles redraws the queue modes, written through the mode port, and the class
and port modes, and two commits in three also redraw the ranges. The
testbench keeps, for every class and every pointer the specification allows,
the deficits each queue may have, so the steps a selection made before a
commit, the old or new quantum of a pass before it and the pointer restart at
``QBASE`` need no guess. Every launch must be selected by one of them, and the
scheduler's assertions must hold, over 60,000 cycles with 18 to 21 commits.
The test reports how often a deficit was taken from another class's slot or
from a RAM write the read missed, and the cycles of visit hold. It passes at
seeds 1 to 3. On the RTL before slots could give up their queue, it failed at
seeds 1 to 3 (at seed 1, ``a_fast_covers`` at cycle 3,408, at the first commit
that moved ranges).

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
   * - spill_refill_mixed with ``+HOLD_PORT=4``
     - the same traffic with port 4 held from the start to the end of the
       held phase, so the rest of a packet split across spill blocks waits
       on chip at every quiescent point. At each of them, and at the end,
       ``QSTAT_ONCHIP`` and ``POOL_USED`` must follow the spill read rule and
       ``FREE_CELLS`` must equal 65,536 less the cells held on chip by the
       counters, a shared cell once. The test prints both. A cell used by the
       buffer outside every counter, or a counter released before its cells
       are read, fails the counter check
   * - spill_held_budget
     - the buffer budget met exactly (65,362 cells): pool 1 sized by the
       lossless pool rule for class 3 of every port (XOFF 1,000), headroom by
       the formula at a pause delay of 1 us, a refill pool of 12,288 cells
       and pool 0 taking the rest. Ports 0 to 3 are held by their credits,
       and 64 lossy queues of their classes 0 and 1, spill enabled with a
       ``REFILL_TARGET`` of 192, receive 9,216-byte packets at 360 Gb/s from
       ingress port 4 for 60,000 cycles, with the DRAM model at half its
       rate so that pool 0 fills. Beside them a lossless 5-to-1 incast from
       ports 0, 1, 2, 3 and 5 runs into port 4 at line rate, each peer
       stopping one pause delay after its XOFF, with egress class 3 of port
       4 paused for 20,000 of every 25,000 cycles. Then the counters are
       checked with the ports still held, the ports are released at four
       times their line rate and the traffic drains. It fails when
       ``BUF_STALL_CNT`` is not 0 at the end, when a lossless copy is dropped
       or never leaves (``LOSSLESS_DROP_CNT``, the model and the egress
       monitor), and on the conservation and counter checks of every
       migration test. It prints the cycles in which ``o_in_tready`` was low
       while a beat waited, the lowest ``FREE_CELLS`` and the highest
       ``POOL_USED`` and ``REFILL_POOL_USED`` polled every 250 cycles. With
       ``REFILL_POOL_SIZE`` at 4,096, the 64 queues' partly landed 9,216-byte
       packets filled the refill pool and its drain went through the landing
       loan one burst at a time, about 1,000 cycles per burst, so the refill
       pool was raised to 12,288
   * - refill_many_queues
     - more spilling queues than refill tags. 120 lossy queues of ports 0 to
       3, 30 per port spread over the classes, have spill enabled with
       ``SPILL_TH`` 40, ``SPILL_EXIT`` 20, ``REFILL_TARGET`` 2 and
       ``DRAM_WEIGHT`` 1. ``POOL_SIZE[0]`` is 40,000 and the other pools 0, and
       the DRAM answers in 100 to 400 cycles. Each queue receives 50 packets
       of 64 to 256 bytes, in rounds over the queues in random order, while
       the egress stream runs, so every queue spills and more queues hold
       written blocks at once than there are read tags (64). The test waits
       until every written block has been read back and then drains. A
       watchdog ends the run when no refill read is presented for 20,000
       cycles while written blocks wait in DRAM and no read is outstanding,
       and prints the queues that are not ``NORMAL`` or hold cells in DRAM
       with their ``QSTAT_DRAM``. With more than 64 queues the test also
       fails when no more than 64 held written blocks at once.
       ``+QUEUES=N`` (1 to 252) and ``+REFILL_TARGET=N`` change the load, and
       the list runs 66 queues and 90 queues with a target of 7 beside the
       default at seeds 1 to 3
   * - refill_commit_mix
     - a refill decision across a commit. Queue 0 of the 25 Gb/s port 0 has
       spill enabled with ``SPILL_TH`` 600, ``SPILL_EXIT`` 1, ``REFILL_TARGET``
       500 and ``DRAM_WEIGHT`` 1, ``POOL_SIZE[0]`` is 40,000 and the other
       pools 0, ``REFILL_POOL_SIZE`` is 288 and the region 4,096 blocks
       (configuration A). It receives 3,000 packets of 64 bytes back to back,
       the port drains for 14,000 cycles, and then ``i_eg_tready`` is held low.
       After 3,000 cycles and a quiet bus the test reads ``REFILL_POOL_USED``
       (R), ``QSTAT_ONCHIP`` and ``QSTAT_DRAM`` and requires, by the rules of
       Refill, that no burst can be issued under A or under B
       (``REFILL_TARGET`` 50 and ``REFILL_POOL_SIZE`` 5,000). Under A, R + 7
       must be above 288 - 160, and the loan cannot be taken, because a packet
       of one cell is never partly committed. Under B, ``QSTAT_ONCHIP`` less
       the cells of the packets after the last one written to DRAM, which
       bounds H from below, must be at least 50. The queue must also be
       ``SPILLING`` with cells in DRAM, and the test fails without running the
       rounds when any of this does not hold. 30 rounds (``+ROUNDS=N``) then
       commit B and A in turn, each followed by 2,100 to 2,600 cycles drawn
       from the seed. No refill read may be presented on AR during the rounds,
       and ``REFILL_POOL_USED``, read every 250 cycles, must stay at R. Every
       refill read is printed with its cycle and the completing cycle t of the
       COMMIT before it. The egress is then released and the drain is judged as
       in every migration test. Counters are compared only at the end, because
       the model learns of a launch from its first egress beat and launched
       beats wait behind ``i_eg_tready``
   * - spill_restart_abandon
     - queues that spill again while their abandon waits behind others.
       Queues 256 to 265 of port 4 are lossy with spill enabled, ``SPILL_TH``
       320, ``SPILL_EXIT`` 100, ``REFILL_TARGET`` 300 and ``DRAM_WEIGHT`` 4,
       ``REFILL_POOL_SIZE`` 2,000 and ``POOL_SIZE[0]`` 40,000 with the other
       pools 0. The DRAM answers reads in 600 to 1,200 cycles and write
       responses 5 to 15 cycles after the last data beat. Every 2,000 cycles
       for 30 rounds (``+ROUNDS=N``) 8 packets of 9,216 bytes and 8 of 64 to
       256 bytes go to the active queues (the blockers and the present and
       next candidate). In each of 8 events (``+EVENTS=N``,
       4,000 cycles apart by ``+SPACING=N``) the next write response of one
       of the candidate queues 256 to 263 (``+CANDIDATES=N``) fails, and then
       the next one of each blocker queue 264 and 265 (``+BLOCKERS=N``), so the
       candidate's abandon waits behind the blockers' while it spills again.
       ``+B_FIRST`` also fails a header of the first blocker on its read and on
       the read once more, in flight across the write errors. Each event's
       abandons must set ``IRQ_STATUS.DRAM_LOST`` within 10,000 cycles, every
       queue must read ``NORMAL`` with 0 in ``QSTAT_DRAM`` within 150,000
       cycles of the end of the traffic, every block of a segment that was
       not abandoned must have been read back, ``BRESP_ERR_CNT`` is compared
       with the failed responses and the final counters with the model. The
       list runs the default at seeds 1 to 3, ``+B_FIRST`` with 36 rounds at
       seeds 2 and 3, and one pair of queues
       (one candidate, one blocker, 6 events 8,000 cycles apart) with and
       without ``+B_FIRST``
   * - abandon_burst
     - write responses of eight spilling queues failing together. Queues 128
       to 131 and 192 to 195 (class 0 of the 25 Gb/s ports 2 and 3) are lossy
       with spill enabled, ``SPILL_TH`` 320, ``SPILL_EXIT`` 100,
       ``REFILL_TARGET`` 300 and ``DRAM_WEIGHT`` 4, ``REFILL_POOL_SIZE`` 2,000
       and ``POOL_SIZE[0]`` 40,000 with the other pools 0. The DRAM answers
       reads in 600 to 1,200 cycles and write responses 5 to 15 cycles after
       the last data beat. The queues take 80 Gb/s in turn, 9,216-byte and
       short packets alternately, until each has been refilled and has three
       written blocks not yet read back, and then 2,000 cycles of short packets
       only, so that each spill turn writes one block. The slave then takes the
       next write response of a block of each queue, sets it failing and holds
       it, and the traffic stops. At most eight blocks are in flight, so the
       eight held blocks must be of different queues. As soon as every queue
       reads ``SPILLING`` and has a refill read in flight and landed cells that
       refill must still hold, the held responses are released within 8
       cycles of each other. Otherwise they are released OKAY and the round is
       tried again, up to 8 times. In each of 3 rounds (``+ROUNDS=N``) every
       failed queue must then read ``NORMAL`` with ``QSTAT_DRAM`` 0 within
       40,000 cycles, ``IRQ_STATUS.DRAM_LOST`` must be set and, when all eight
       failed, ``STATUS.DRAM_LOST`` clear, the slave must see one abandon per
       failing response and ``BRESP_ERR_CNT`` must count the failed bursts.
       After the last round the queues spill again, and within 300,000 cycles
       of the end of the traffic every queue must be ``NORMAL`` with
       ``QSTAT_DRAM`` 0. ``STATS_DROPS`` of each queue must count its packets
       that never left, every block of a segment that was not abandoned must
       have been read back, and the counters and conservation are checked as
       in every migration test. ``+FAILING=N`` fails only the first N queues.
       Each round prints the failing cycles, the reads in flight and landed
       cells of each queue and when it was seen ``NORMAL`` and with
       ``QSTAT_DRAM`` 0, and the test ends with the failures per round, the
       failure windows, the most abandons seen open at once and the drain
       cycle. The list runs seeds 1 to 3, and seed 4 with ``+FAILING=4``
   * - bresp_after_turn
     - a spill write response that fails after the turn that wrote its block
       has ended, while other queues take spill turns. Queues 0, 1, 64, 65,
       128 and 129 (class 0 of the 25 Gb/s ports 0 to 2) are lossy with spill
       enabled, ``SPILL_TH`` 320, ``SPILL_EXIT`` 100, ``REFILL_TARGET`` 300,
       ``REFILL_POOL_SIZE`` 2,000, and take 110 Gb/s of 64 to 256-byte
       packets, so that each spill turn writes one block and the engine is
       idle between turns. Reads return in 300 to 600 cycles. The write
       response latency is 8, 40, 120 and 260 cycles (plus 0 to 16) in four
       quarters of the run. After 20,000 cycles, 48 failures
       (``+FAILURES=N``) take the queues in turn. Each holds the next response
       of a fully written block of that queue (L) as failing, and releases it
       a swept 0 to 31 cycles after a trigger, which is the next first burst
       of a block (the end of a turn) at even failures and the last beat of a
       9,216-byte packet sent to another ``SPILLING`` queue (the start of its
       turn) at odd ones. ``IRQ_STATUS.DRAM_LOST`` must be set within 20,000
       cycles, the slave must see exactly one abandon, and 300 cycles later
       ``STATS_DROPS`` of every queue but L must be unchanged. After the drain
       every queue must be ``NORMAL`` with ``QSTAT_DRAM`` 0, every block of a
       segment that was not abandoned must have been read back,
       ``BRESP_ERR_CNT`` must equal the failures, ``RRESP_ERR_CNT`` must be 0,
       no copy may be dropped at admission and ``STATS_DROPS`` of each queue
       must count its packets that never left. The lost packets of a queue
       form runs in its order, and each run must be matched, in order, by a
       failure of the same queue at or after the last beat of the run's last
       packet. At least 20 failures must be injected, and the counters and
       conservation are checked as in every migration test. The model alone
       would not catch a wrong abandon, because it takes every spilled packet
       of a queue that has had any abandon as lost. The list runs seeds 1 to 3
   * - header_reread_abandoned
     - a header read of a segment that is already abandoned fails again.
       Queues 256 (A) and 257 (B) of port 4 are lossy with spill enabled,
       ``SPILL_TH`` 320, ``SPILL_EXIT`` 100, ``REFILL_TARGET`` 300 and
       ``DRAM_WEIGHT`` 4, ``REFILL_POOL_SIZE`` 2,000 and ``POOL_SIZE[0]``
       40,000 with the other pools 0, and write responses come 5 to 15 cycles
       after the last data beat. In each of 6 rounds a header of A fails on
       its first read and the slave holds the read once more; a write of B and
       then one of A fail, A gets a stream of short packets so that it spills
       again at once, and the held read returns with its header failing again
       60 to 450 cycles after ``IRQ_STATUS.DRAM_LOST`` is first set. Software
       clears ``IRQ_STATUS.DRAM_LOST`` at every setting and the test allows
       two settings per abandon (see the README's known issues), so any
       abandon beyond the two fails the round. Every packet of A and B that
       arrived after its queue's failing response must leave, ``STATS_DROPS`` must count exactly
       the packets that did not, the slave must see exactly two abandons and a
       block of A's next segment read back, ``BRESP_ERR_CNT`` and
       ``RRESP_ERR_CNT`` must count exactly the failed write and read bursts
       (the second failure of A's header among them), and each round must
       drain within 100,000 cycles with blocks and copies conserved
   * - abandon_churn
     - random abandons while other abandons are handled. Eight lossy queues of
       ports 3 to 5 with spill enabled, ``SPILL_TH`` 200 to 400, ``SPILL_EXIT``
       80 to 120 and ``REFILL_TARGET`` 20 to 60 below the threshold, spill,
       close and spill again in storms of 20,000 to 40,000 cycles at 1.2 to 1.8
       times their port's rate, with 9,216-byte, middle and short packets and
       a few multicast copies to one spilling and one on-chip queue, followed
       by calm traffic and a pause. The DRAM answers reads in 600 to 1,200
       cycles out of order and write responses 5 to 15 cycles after the last
       beat. During storms, every 2,500 to 6,000 cycles, two or three writes of
       different queues fail (the next queue's soon after or up to 300 cycles
       later, each followed by a few short packets so it spills again), or
       the header_reread_abandoned sequence runs, or a header fails once or
       twice, or data beats fail. ``IRQ_STATUS.DRAM_LOST`` must be seen within
       20,000 cycles of each abandoning failure. After each pause every queue
       must be ``NORMAL`` with ``QSTAT_DRAM`` 0 within 50,000 cycles plus twice
       the largest port backlog at line rate. At the end ``BRESP_ERR_CNT``
       must equal the failing write responses, and ``RRESP_ERR_CNT`` must
       count exactly the read bursts with a failing beat, including reads
       discarded after their segment was abandoned. Drops and packets per
       queue, the counters and conservation are checked, and every written
       block that no error reached must have been read back (``+CYCLES=N``
       sets the 500,000 cycles of traffic)
   * - line_rate_64_spill, line_rate_65_spill, line_rate_66_spill
     - the load of line_rate_64, 65 or 66 on ports 0 to 4 with limits of 8,000
       cells, and packets of the same size at 30 Gb/s (``+LOSSY_GBPS=N``) to
       queues 320, 336 and 360 of the 10 Gb/s port 5, which spill with
       ``SPILL_TH`` 64, ``SPILL_EXIT`` 32, ``REFILL_TARGET`` 48 and a
       ``QUANTUM`` of 2,048 bytes. After an 8,000-cycle warm-up the window of
       60,000 cycles (``+CYCLES=N``) is cut into ten slices. In every slice
       cells must be written to DRAM and packets refilled, a poll of
       ``QSTAT_STATE`` must find a queue ``SPILLING``, and every spill queue
       must be seen ``SPILLING``. Ports 0 to 4 must reach 199 Gb/s on the
       wire, as in the throughput row. Counters are compared with port 5 held
       after the load, so cells wait in DRAM, after its drain and at the end,
       and no queue may drop
   * - spill_bandwidth
     - 150 Gb/s to four queues of port 4 and 48 Gb/s to one queue of each
       25 Gb/s port. Over a 30,000-cycle window (``+CYCLES=N``) the payload
       bytes of W and R beats together must reach 60% of the 44.5 bytes per
       cycle of the DRAM, with both spill and refill running. The figure is
       printed
   * - spill_bandwidth_64
     - the same with 64-byte packets throughout. The spill engine then takes
       one cell per packet, so the figure shows its rate per packet
   * - spill_25g_no_gap
     - a 25 Gb/s queue held with 240 packets of 1,000 bytes is released at
       500 ns latency. While the port is held, ``QSTAT_DRAM`` must show cells
       in DRAM and ``REFILL_POOL_USED`` may exceed ``REFILL_TARGET`` (96) by at
       most one burst and one partly landed packet. From the first beat the port's MAC
       receives until the queue's last packet, the MAC is never empty
   * - spill_100g_500ns
     - the same for a 100 Gb/s queue with about 600 KB of packets of 1,500
       bytes (400 packets), or of 64 bytes (9,375 packets, seed 2,
       ``+LENGTH=64``), ``SPILL_TH`` 1,024 and ``REFILL_TARGET`` 512. The wire
       rate of the drain is printed
   * - spill_100g_staging
     - queue 256 ``SPILLING`` with port 4 held (``SPILL_TH`` 64,
       ``REFILL_TARGET`` 32) receives 100 Gb/s on the wire of 64-byte (seed
       1), 65-byte (seed 2, ``+LENGTH=65``) or 129-byte packets (seed 3,
       ``+LENGTH=129``), 0.26, 0.51 and 0.44 cells per cycle. H is constant,
       so the rise of ``QSTAT_ONCHIP`` is the rise of T. After a warm-up of
       6,000 cycles the queue must be ``SPILLING`` at eight polls over 40,000
       cycles, and ``STATS_WMARK`` (read at both ends) may exceed the ``QSTAT_ONCHIP`` of the start by at most 124
       cells. A turn may start once T holds 31 cells and, at the arrival
       rate, removes what arrives during it, so T stays below two blocks'
       worth. The other two blocks are margin for the turn overhead. A spill
       rate 10% short of the arrivals raises T by over 1,000 cells. No packet
       may drop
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
   * - bresp_refill_window
     - queues 256, 0 and 64 spill at once (``SPILL_TH`` 32, ``SPILL_EXIT``
       16, ``REFILL_TARGET`` 64) with ``REFILL_POOL_SIZE`` 288, flooded at
       110, 32 and 32 Gb/s so that every queue stays in DRAM and is refilled
       while its port drains. Once every queue has been refilled, nine rounds
       take the queues in turn. A round waits for a refill read of the
       victim to be accepted on AR and then fails the next write response of
       a spill burst of the victim's blocks. In the last three rounds the
       response is failed while a refill read of the victim is held waiting
       on ``ARREADY`` (``fail_on_waiting_read``). At least half of the
       failing responses must come with a refill read of the victim in
       flight or waiting, and one at least with a read waiting. The numbers
       are printed for every failing response. ``IRQ_STATUS.DRAM_LOST``
       must be set within 10,000 cycles of the failing response, exactly one
       segment is abandoned per round, and in the 3,000 cycles that follow
       every other queue that still holds cells in DRAM must have a refill
       read accepted. Both waits are the test's own margins, since the
       specification gives no cycle bound for the abandon or for refill
       service. After the drain every queue is ``NORMAL`` with nothing
       in DRAM, ``REFILL_POOL_USED`` is 0, ``STATUS.DRAM_LOST`` is clear and
       ``BRESP_ERR_CNT`` is 9. The slave's abandon checks (no refill read of
       the queue first presented after the failing response, none of any
       queue in the four cycles after it), the AXI assertion that a
       presented read stays presented, the model's count of lost copies and
       the end-of-test conservation judge the rest. ``+ROUNDS=N`` sets
       the number of rounds and ``+FLOOD=N`` floods N more cycles after them
   * - bresp_bound_place
     - queues 256 and 0 spill 1,500- to 9,216-byte packets at 90 Gb/s each.
       Each of 24 rounds holds every write response until the spill engine
       stops, for lack of write IDs (every third round) or with ``AWREADY``
       held low after eight bursts are out, waits 1,500 cycles so that blocks
       are staged, and then fails the oldest outstanding burst of queue 256
       in cycle F. The ID rounds give back 4 to 11 OKAY responses, one per
       cycle, just before F. The ``AWREADY`` rounds release ``AWREADY`` from
       F - 2 to F + 1. The remaining responses follow, one per cycle, and
       ``AWREADY`` and ``WREADY`` stay high for 16 cycles after. Each round
       must end in one abandon with ``IRQ_STATUS.DRAM_LOST``. The place bound
       of late first bursts is checked by the slave, and the test fails when
       no first burst of an abandoned segment came at place ``+EXPECT_PLACE``
       (1 unless given) or later. ``+AW_TRACE`` prints every spill AW
       handshake with the cycle its address was first presented
   * - bresp_late_block
     - the queues, thresholds and flood of bresp_refill_window. After 20,000
       cycles twelve rounds take the queues in turn. A round holds
       ``AWREADY`` low for 40 to 160 cycles while the last burst of one of the
       victim's blocks is presented, then fails a ready write response of the
       victim's spill bursts and ends the hold (``fail_on_held_write``), so
       that the victim's next first burst can wait behind the held one and be
       presented after the failing response. ``IRQ_STATUS.DRAM_LOST`` must be
       set within 10,000 cycles of the failing response and exactly one
       segment is abandoned per round. After the drain every queue is
       ``NORMAL`` with nothing in DRAM, no burst is outstanding and
       ``BRESP_ERR_CNT`` is 12. The slave's placement of late blocks and its
       checks judge the rest, and the test prints the late blocks of each
       kind. ``+ROUNDS=N`` sets the number of rounds
   * - bresp_bound_exact
     - each bound that follows a failing spill write response in cycle F,
       reached exactly. Queue 256 spills packets of 1,500 to 9,216 bytes at
       150 Gb/s, and queue 0 spills and is refilled at 40 Gb/s into its 25G
       port. 16 place rounds hold every write response and hold ``AWREADY``
       low from the first presentation of a first burst (``hold_first_bursts``)
       for 1,500 cycles, so the address path fills and blocks are staged
       behind it, then fail the oldest outstanding burst of queue 256 in F
       and raise ``AWREADY`` in F - 2 to F + 1, in turn. 16 hold rounds hold
       the write responses and hold ``ARREADY`` low while a refill read of
       queue 0 is presented, fail the oldest burst of queue 256 in F and raise
       ``ARREADY`` in F + 1 to F + 6, in turn, so that the next refill read
       is presented as early as the hold allows. Each round must end in one
       abandon with ``IRQ_STATUS.DRAM_LOST``. The slave's checks judge the
       bounds (no first burst of an abandoned segment past place 4, no
       refill read first presented in F + 1 to F + 4, none of the failing
       queue after F), and the test fails unless a first burst of an
       abandoned segment came at place 4 and a refill read was first
       presented in F + 5. ``+ROUNDS=N`` sets the rounds of each kind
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
       ``DRAM_WEIGHT``. At 24 Gb/s the steady traffic of the four spilling
       queues, written in full blocks and read back, takes 43.7 bytes per cycle
       of DRAM (the header slot and the unused part of each packet's last cell
       included), 98% of its peak, and at 18 Gb/s 32.8 bytes, 74%. While all
       four spill, the backlog therefore drains only through the 2% left, and
       once DRAM has room, through the 1 Gb/s left on each port. ``SPILL_EXIT`` is 500 cells, above
       what a queue holds while its steady traffic loops through DRAM (about
       180 cells at 500 ns with a ``REFILL_TARGET`` of 200). 300,000 cycles after the incast every queue
       must be ``NORMAL``, DRAM must fall quiet, and no packet may drop. The
       list also runs seed 4 at 24 Gb/s, and seed 1 with ``+DRAM_GBPS=225``,
       which fails when a spill turn starts without its start condition and
       writes a short block, because such blocks take up any spare bandwidth.
       ``+MIG_TRACE=N`` prints the DRAM rates, each port's rate and idle
       cycles and the fill of the blocks read back every N cycles, and
       ``dv/tb/sht_tb_spill_watch.sv`` added to the run prints every migration
       state change, what the exit scan reads and the condition behind each
       spill turn, without touching the ports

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
  the port of the queue's egress class in a configuration active at some
  cycle from the packet's earliest launch to its first beat.
* The beats of one port form whole packets, at most two packets are in
  progress at once, and the packets of one queue leave in ingress order with
  their bytes unchanged.
* The beats sent to a port never exceed its initial credit plus the credits
  returned. At the last beat of every packet, the credits returned up to
  ``LAUNCH_EG_MIN`` + ``CREDIT_LAT`` cycles before its first beat, plus the
  largest ``PORT_CREDIT_INIT`` active in the 4,096 cycles before it, must cover
  the beats of the port's packets up to and including it.
* Out of reset the egress outputs hold from the falling clock edge, at which
  the testbench changes every input, to the next rising edge, as outputs
  driven from registers do. A path from an internal register through logic to
  an output is not seen at the ports.
* ``o_pfc_xoff`` is low for every lossy class from 16 cycles after a commit,
  and follows the model's crossings of XOFF and XON within the windows above.
* ``o_apb_pready`` is low in the setup phase. A flop-register read that is not
  refused completes with two wait states, and a flop-register write and every
  transfer answered with PSLVERR with none. A table access waits at least three
  cycles. Outside initialization and refresh, an access to ``QCFG`` or
  ``MCAST`` waits exactly three and a read of ``QSTAT`` or ``STATS`` at most 16.
  A read answered with PSLVERR returns 0.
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
  after a failed header. No refill read is first presented in the four cycles
  after a failing spill write response.
* At the end of a test with a DRAM region, ``DRAM_FREE_BLOCKS`` plus the blocks
  counted in ``DRAM_LOST_BLOCKS`` equals the region's data blocks, and every
  admitted copy has left, been counted lost or is still held.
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

A packet declared with 128 bytes or fewer has one beat, and it cannot end
before its first beat. The four bins of TLAST early with a length below 64, of
64, of 65 and 66, and of 67 to 128 bytes are therefore ignore bins of the
ingress covergroup. The length_errors test sends the other bins of TLAST early
and late, including lengths out of range (0, 63, 9,217 and 12,000 bytes) that
end early or late, and checks them against the model.

Formal proofs
-------------

``make formal`` proves the ownership of cells and the order of queues with
SymbiYosys on small instances of the units, then runs the same harnesses in the
simulator with random stimulus. Each harness takes a 64-bit random word per
cycle, turns it into requests that keep the interface rules of the unit, and
keeps a shadow model written from the specification. Yosys takes only
immediate assertions, so the proof form of every property is one expression
checked in every cycle after the first. The simulation form states the same
property as concurrent SVA with its latency. ``make formal`` fails on a failed,
undecided or errored proof and on any assertion or ``$error`` in simulation. The
simulation runs use ``SEED`` (default 1) and ``FORMAL_CYCLES`` (default
20,000), start the unit from a random two-state value, and reset it under
traffic about once in 5,000 cycles, at the rising edge and for 1 to 4 cycles,
so that the assertions of the unit are run through resets of one cycle (see
the Assertions section of the microarchitecture). Each run fails when it saw
too little traffic for its checks to matter.

.. list-table::
   :header-rows: 1
   :widths: 16 30 18 36

   * - Proof
     - Instance
     - Engine
     - Result
   * - ``cellfree``
     - ``sht_cellfree``, 4 banks of 4 rows (16 cells), 3 read ports
     - smtbmc with Yices, k-induction of depth 1
     - proved for every reachable state
   * - ``qm_order`` (``bmc``)
     - ``sht_qm``, 4 queues, 16 descriptors
     - smtbmc with Bitwuzla
     - bounded, no failure in cycles 0 to 15 after reset (depth 16)
   * - ``qm_order`` (``reach``)
     - the same harness, one migration traced
     - smtbmc with Bitwuzla
     - expected to fail within depth 16, which shows that the bounded proof
       holds a whole migration

The proofs run ``FORMAL_JOBS`` (default 2) at a time. On the design before
spill pops offered room, ``make formal`` took 28 minutes on the shared 8-core
build machine under load from other jobs: the ``qm_order`` bounded proof took
28 minutes, the ``cellfree`` induction 6.6 minutes beside it, ``reach`` 30
seconds after it, and the two simulation runs a few seconds. The last step of
the bounded proof took about half of its time, and each step about twice as
long as the one before. On the present design, under heavier load, the
``cellfree`` induction took 5.7 minutes and ``reach`` 52 seconds, and the
bounded proof took 3.8 minutes for step 13 and 16.7 minutes for step 14; its
last step had run for more than 20 minutes without a result when that run was
stopped. With smtbmc and Bitwuzla in place of ABC ``bmc3`` the same bounded
proof of the present design finished in 475 seconds on the same machine under
lighter load, and in 431 seconds in a run of the whole CI script, with ``reach``
failing as it must after 71 seconds and the ``cellfree`` induction passing in
164 seconds, so the proofs use that engine.
With seed 1 the cell buffer run allocated 7,133 cells, counted 693 of them
in the cycle of their pop, freed 5,254 by reads and released 1,786, and the
queue manager run made 6,711 launches, 190 spill pops of a packet and 189
splices. ``sby -f formal/cellfree.sby bmc`` runs the cell free list harness as a
bounded check of depth 10, which gives a trace when the induction fails.

The queue order proof is bounded. An inductive proof would need invariants
that tie every shadow list to the queue manager's linked list: the descriptor
at each position reached by following the link RAM from the head, the
prefetched head and successor, the tail, the free descriptor ring, and the
views that each side keeps of the other, all corrected for the operations in
flight in both pipelines. ``sby prove`` with smtbmc and k-induction of depth 4
fails its induction step from an unreachable state (on ``a_lists_fit`` in the
last run, with a shadow list already full).
The depth of 16 is chosen so that one queue can go through a whole migration
with the others active, and the ``reach`` task checks this on every run: it
asserts that no such migration completes, and it must fail. Its trace starts
the spill of a queue in cycle 5, adds a second packet to T and pops the first
in cycle 6, closes in cycle 7, takes a refill append for another queue in
cycle 8 and splices in cycle 9. The other queue's launch leaves in cycle 14
and the packet that was in T leaves as a launch in cycle 15. Cycles 1 to 4
clear the tables. A change of the queue manager that lengthens a migration
makes ``reach`` pass, so ``make formal`` fails until the depth is raised.

Within 16 cycles at most 11 operations reach the enqueue side, so the proof
never reuses a freed descriptor, and no third launch of a queue leaves within
it. Both are checked by the simulation runs only.

The queue manager takes ``QUEUE_COUNT`` and ``DESC_COUNT`` parameters for
these instances, and the descriptor free list takes ``DESC_COUNT``. Their
defaults are the package sizes. The bounded proof starts the tables and
registers at zero to keep the search within the time budget, and the
simulation runs cover the random start.

Cell ownership
~~~~~~~~~~~~~~

The harness ``formal/sht_cellfree_fv.sv`` pops cells from the head slots of
the bank free lists (at most three cells per cycle), writes a count of 1 to 7
for each allocated cell on a bank whose count port is not taken by a
write-back, either in the cycle of its pop (as a refill write lands its cell)
or later, reads counted cells that have owners left on the three
read ports (one read per bank per cycle), and releases an allocated refill cell
with no read in flight on a bank with no read push. The shadow keeps for every
cell whether it is allocated, whether its count is written, and its owners not
yet read.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Meaning
   * - ``a_own_exact``
     - every cell is either allocated or listed exactly once in its bank's
       free list (head slots, the stored row on its way to the slots, stored
       rows and rows never handed out), never both and never twice
   * - ``a_pop_free``
     - a popped row is free, and the two rows of a two-cell pop differ
   * - ``a_push_match``
     - a row returns to its free list exactly when its last owner's read
       writes back, two cycles after the read, or when it is released
       (``a_last_read_frees`` and ``a_push_only_freed`` in simulation)
   * - ``a_count_match``
     - the count a read returns equals the owners before that read
       (``a_count_owners`` in simulation)
   * - ``a_free_count``
     - ``o_free_cells`` equals the free cells, less the cells popped in the
       previous cycle, which it counts one cycle late
   * - ``a_pipe_match``, ``a_words_match``, ``a_lists_sane``
     - the read pipeline, the count words and the free list pointers agree
       with the shadow; these make the properties above inductive

Queue order
~~~~~~~~~~~

The harness ``formal/sht_qm_fv.sv`` tags every ingress and refill packet with
a sequence number in its first cell field. Enqueues, refill appends, migration
commands and spill requests are held until accepted. A queue is launched only
when its last scheduler event reported a backlog (an enqueue event counts in
the cycle it arrives) and the dequeue event of its previous launch has
arrived. A spill pop offers either all the room or none, the lossless modes
are all off and the stop is never raised, so a pop takes the head of T when T
holds a packet and that packet is lossy, and a pop with no room leaves T as it
is. Close, splice and abandon are issued only for a queue that the shadow
shows out of ``NORMAL`` after the operations accepted so far, one at a time per
queue until the queue manager accepts it, and never while a spill pop of that
queue waits. The spill engine's view is taken from the shadow rather than from
the migration events, because with the events no whole migration fitted in the
first 20 cycles after reset, a depth the bounded proof cannot reach in its
time budget. Taking an enqueue event in its own cycle saves one more cycle.
Status reads are never in consecutive cycles. The shadow keeps H and T of every queue and
its migration state, and applies the routing and transitions of the Queues and
migration section of the specification. The dequeue operation of a cycle is
applied before the enqueue-side operation of the same cycle, and the order of
enqueue-side operations (ingress, refill append, command) is taken where the
queue manager accepts them, one per cycle. Migration order H, S, T reduces
here to the queue manager's share: T is popped in order and a splice appends T
behind H.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Meaning
   * - ``a_launch_backlogged``
     - a launch from the scheduler's view finds H not empty
   * - ``a_backlog_reported``
     - a queue with packets in H is shown backlogged to the scheduler, or has
       a launch waiting for its dequeue event, within ``QM_EVT_LAT`` + 1
       cycles (a bound on progress: a queue that the scheduler never sees
       backlogged is never launched)
   * - ``a_launch_order``
     - ``QM_LAUNCH_LAT`` cycles after a launch, the launched descriptor is the
       oldest packet of H of that queue, and no launch leaves otherwise
       (``a_launch_order`` and ``a_launch_asked`` in simulation)
   * - ``a_spill_order``
     - ``QM_LAUNCH_LAT`` cycles after a spill pop that takes a packet, the
       answer carries the oldest packet of T, and a pop that takes nothing
       gets no answer (``a_spill_order`` and ``a_spill_asked`` in simulation)
   * - ``a_desc_conserved``
     - the free descriptor count equals 16 less the packets of every shadow
       list and the descriptors taken in the last two cycles, whose frees are
       still on their way to the count
   * - ``a_lists_fit``
     - no shadow list outgrows the 16 descriptors

With unique tags, a lost or duplicated packet shows as a wrong tag at a later
launch or pop of its list, and ``a_desc_conserved`` shows it in the cycle its
descriptor is dropped or taken twice. The acknowledgement that every pop gets
two cycles after it is not checked by the harness, and the stop, the lossless
modes and a room smaller than the head are not driven.

With seed 1 the simulation run completed one migration of the kind the
``reach`` task traces in 20,000 cycles, so order after a splice of a T that
still holds packets rests mainly on the proof.

Planted faults
~~~~~~~~~~~~~~

Each property was seen to fail on a fault planted in a copy of the design,
in the simulation run (5,000 cycles, seed 1) and in a proof. The cell
buffer faults were proved with the ``bmc`` task at depth 10 on 2 banks of 2
rows. The first seven queue manager faults were proved with an earlier
version of the ``qm_order`` harness, whose spill engine and scheduler views
came from the events alone, at depth 15, and the last two with the present
harness at depth 16. The step is the first failing cycle of the proof.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Planted fault
     - First failing property
     - Proof
   * - a row returns to its free list at a count of 1, with one owner left
     - ``a_push_match``
     - fails at step 5
   * - a one-row pop leaves the row in the head slot
     - ``a_own_exact``, ``a_pop_free``
     - fails at step 2
   * - the read bypass from the third stage is removed
     - ``a_count_match``
     - fails at step 6
   * - a refill release is not added to the free count
     - ``a_free_count``
     - fails at step 3
   * - every dequeue event reports a backlog
     - ``a_launch_backlogged``
     - fails at step 11
   * - a spill pop takes the head of H
     - ``a_spill_order``
     - fails at step 10
   * - the descriptor is read at the new head's address
     - ``a_launch_order`` (``a_spill_order`` first in the proof)
     - fails at step 11
   * - the new head always comes from the second slot
     - ``a_launch_order``
     - passes at depth 15; not rerun with the present harness, where the
       third launch of a queue, which would show it, leaves after cycle 15
   * - a splice into a non-empty H does not link T
     - ``a_launch_order``
     - passes at depth 15; not rerun to the end with the present harness,
       where the launch that reads the missing link leaves after cycle 15
   * - every spill pop frees a descriptor, one that takes nothing included
     - ``a_desc_conserved`` (and ``a_free_once`` of the free list)
     - fails at step 8
   * - a splice into an empty H links T behind the stale tail of H instead
       of swapping the slots
     - ``a_backlog_reported``
     - fails at step 11

``a_lists_fit`` guards the shadow lists and has no planted fault.

Spill unit accounting
---------------------

The spill unit testbench models the queue manager, the cell buffer, the block
manager, refill and the DRAM slave around the spill engine. Its refill model
reads no block of a segment after the cycle of that segment's failing write
response, and the first burst of any further block of that segment must be
shown no later than two cycles after the response.

At each abandon the packets lost with the segment, taken as the engine's pops
less the model's appends since the queue's last abandon, must equal the popped
packets that the model has not delivered. A test ends after a drain in which
every queue returns to ``NORMAL`` and the engine then shows no pop, cell read,
allocation, free, write, lost count or command for 200 cycles, because an
abandon still reads the cells of its dropped packets and returns its blocks
after its queue is normal again. At the end every block of the pool must be
free, or held and counted lost, and every admitted cell must have left the
model (spliced to H or refilled) or been lost with a segment. Every popped
packet must have been read whole.

The testbench gives each packet a charge (``MIN`` or ``POOL``) and a pool and
counts every spill read that the cell buffer takes against the packet it
belongs to. Each read release must carry exactly the cells read since the one
before, by queue, minimum and pool, and it must stay unchanged until it is
taken. Admission's ready is low at random and in runs of 5 to 40 cycles,
except in the rate tests, which keep every ready high. No block may show its
first write address before as many read releases have been taken as blocks
have started, no abandon may be reported with a read not released, and at the
end the released cells must equal the popped cells.

The end checks were run against deliberate test bugs, each applied to a copy
of the spill engine under ``build/`` and run as ``spill bresp_error 1`` in the
simulator.

.. list-table:: Deliberate test bugs of the spill unit testbench
   :header-rows: 1
   :widths: 44 56

   * - Deliberate test bug
     - Result
   * - an abandon goes from its dropped reads straight to the lost count, so
       the blocks allocated ahead are never returned (a leaked block)
     - failed: 162 blocks free and 94 held at the end against 18 counted lost
   * - an abandon whose popped packet still has cells to read skips the
       dropped reads (lost cells)
     - failed: a splice of a queue with a popped packet not read whole, first
       at cycle 2,948, and the run stopped after 21 errors
   * - the pop count of each abandon is one short
     - failed: the lost packets by the rule differ from the undelivered ones
       at the first abandon
   * - every read is charged to its pool, none to the minimum
     - failed: the first read release, at cycle 306, carries no minimum cells
       against 19 read
   * - a block is handed to the write side while its read release waits
     - failed: a block's first write address before its release, first at
       cycle 142
   * - an abandon is reported without waiting for its read release
     - failed: the release changed before it was taken and the abandon had 10
       cells read and not released, at cycle 2,997

Two bounds follow a failing spill write response in cycle F: a first burst
of a block of the abandoned segment comes no later than the fourth place among
the spill bursts first presented after F, and no refill read is first
presented in F + 1 to F + 4. Both are checked exactly by the slave, and
bresp_bound_exact reaches each of them on this design: place 4 and a refill
read first presented in F + 5, at seeds 1 to 3. The table below lists the
deliberate test bugs tried against these checks. Each was applied to a scratch
copy of the sources under ``build/``, with the top-level testbench of the same
state. The hold one cycle shorter is caught, by the check of the four cycles
after F. The blocks marked one cycle late are not caught: a first burst at
place 5 needs the spill engine to issue in every cycle from F - 1 to F + 3 on
an idle address path, with two blocks of the queue ready to write within three
cycles. Holding ``AWREADY`` from a first burst fills the address path instead,
so the next first burst of the queue stays at place 4. Holding every write
response until no write ID was free, and freeing one per cycle around F,
released the four bursts of one block and no second block within 30 cycles, so
its late first bursts stayed at place 1 (bresp_bound_exact in an earlier form,
16 rounds at seed 1).

.. list-table:: Deliberate test bugs of the late first burst bound
   :header-rows: 1
   :widths: 30 16 14 40

   * - Deliberate test bug (old text, new text)
     - File and line
     - Test and seed
     - First failing check and cycle
   * - ``if (o_err_valid && (trk_job_r[i].qid == o_err_qid)) begin`` becomes
       ``if (err_d_r && (trk_job_r[i].qid == err_qid_d_r)) begin``
     - ``rtl/spill/sht_spill_write.sv`` line 353
     - ``bresp_bound_place`` seed 3
     - not caught by the place check (latest place 4, two late first bursts
       at place 4 against one without the bug); the run fails at cycle
       41,726 on the abandoned-segment count, as it does without the bug
   * - the same
     - the same
     - ``bresp_bound_place`` seed 1
     - not caught by the place check (latest place 4, three late first
       bursts at place 4 against two); the run fails at cycle 115,471 on the
       abandoned-segment count, as it does without the bug
   * - the same
     - the same
     - ``bresp_bound_place`` seed 2
     - not caught: the run passes, with three late first bursts at place 4
       against one (without the bug the run fails at cycle 75,828 on the
       abandoned-segment count)
   * - the same
     - the same
     - ``bresp_bound_exact`` seeds 1 and 2
     - not caught: both runs pass, latest place 4 (9 and 10 late first bursts
       of abandoned segments checked), as without the bug
   * - ``localparam int unsigned WR_ERR_LAT = 4;`` becomes
       ``localparam int unsigned WR_ERR_LAT = 3;`` (the refill-read hold one
       cycle shorter)
     - ``rtl/dram/sht_dram_arb.sv`` line 102
     - ``bresp_bound_exact`` seed 1
     - caught at cycle 28,898: a refill read first presented 4 cycles after a
       failing spill write response; six such reads in the run, and no read
       in F + 5 (earliest F + 4)
   * - the same
     - the same
     - ``bresp_bound_exact`` seed 2
     - caught at cycle 38,443, the same check
   * - the same
     - the same
     - ``bresp_refill_window`` seed 1
     - caught at cycle 18,895: a refill read first presented 4 cycles after
       a failing spill write response, which was also a read of the
       abandoned segment after its abandon
   * - the same
     - the same
     - ``bresp_refill_window`` seed 2
     - caught at cycle 40,890: a refill read first presented in F + 4, which
       the former check of three cycles after F did not cover

Coverage
--------

``make coverage`` builds the top-level testbench and the unit testbenches in
Verilator with line and user coverage, runs every line of
``dv/coverage/tests.txt`` (a testbench, a test, a seed and any plusargs), and
merges the coverage files of the runs. Builds and runs share ``JOBS`` jobs
(the core count by default). The runs start in the order of the list, each as
soon as its own testbench is built, and the list is kept longest run first.
The top-level build therefore starts at once with four jobs, and the unit
testbenches are built and run beside it. Each run starts the design from
random values seeded by the run's seed (``+verilator+rand+reset+2``), which
stands in for the random two-state start of the test target.

Only points in files under ``rtl/`` are counted. The unit testbenches name the
sources through their own folders (``dv/unit/qm/../../../rtl/...``), and these
paths are reduced to ``rtl/`` before the figures are taken, so a line run by a
unit test and by a top-level test is one line.

A line is covered when a block that contains it has run at least once. A branch
is one arm of an ``if`` or ``case``, and it is covered when it has been taken
at least once. The target is 90% for lines and for branches, measured over the
whole design. The target fails when either figure is below 90%, when a cover
point is missed, when a build or test fails, when a tool or file is missing, or
when a line of the coverage report cannot be read.

Every bin of the ingress and egress covergroups and every ``cover property``
of the design must be hit at least once, unless it is an ignore bin. Verilator
does not take the ``ignore_bins`` of a cross and still counts the bin, so the
script reads the ``ignore_bins`` lines of ``dv/tb/sht_tb_pkg.sv`` and marks
those bins ignored. Each must have a comment above it with the reason. The
target also fails when an ignored bin is hit, because its reason then does not
hold, and when an ignore bin names no bin of the coverage data.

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
   * - ``build/coverage/times.txt``
     - wall and processor seconds of every build and run, longest first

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

Twelve more runs are left out because the other runs reach every line, branch
and cover point that they reach: the top-level tests dram_pool_return,
respill_during_refill, counters_64_65_66, sched_small_quantum and
sched_mode_commit, and the scheduler unit tests random, credits, jumbo, reset,
shaper_pir, shaper_two_pass and small_quantum. They still run in ``make test``.
A run is only taken out of the list when the merged figures and the cover
points stay the same without it.

.. list-table:: Run time of ``make coverage`` on the shared 8-core machine
   :header-rows: 1
   :widths: 22 10 18 12 12 12 14

   * - List
     - Jobs
     - Load average
     - Time
     - Lines
     - Branches
     - Cover points
   * - all 142 runs
     - 8
     - 22 to 35
     - 855 s
     - 99.02%
     - 97.72%
     - 84 of 84
   * - 130 runs
     - 8
     - 4 to 42
     - 424 s
     - 99.02%
     - 97.72%
     - 84 of 84

The longest path is the top-level build (about 90 s) followed by
shaper_commit (about 240 s). Taking the processor seconds of each build and run
as its time on an idle machine, the 130 runs take about 5 minutes with 8 jobs.
top sched_reset fails under Verilator and is left in the list, so
``make coverage`` fails until it is fixed.

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Finding
     - Covered by
     - Status
   * - R1
     - counters_64_65_66, release_latency, line_rate_64 to 66,
       line_rate_64_spill to line_rate_66_spill
     - line_rate_64_spill passes. line_rate_65_spill and line_rate_66_spill
       keep 200 Gb/s, but the dequeue's assertion
       ``a_start_in_launch_order`` fires while spill runs, and at 65 bytes a
       block header entry names the wrong packet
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
     - incast_lossless_mcast_spill
     - passes
   * - X1
     - incast_lossless_mcast7
     - passes
   * - X2
     - spill_abandon_mcast
     - passes on seeds 1 and 2
   * - X3
     - mcast_slot_budget
     - passes
   * - X4
     - desc_exhaust_mcast
     - passes
   * - X5
     - copies-left unit test set_busy; the four tests above
     - set_busy passes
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
   * - B1
     - spill unit test abort_held 37; random_mix 1 in the coverage build
     - pass
   * - B2
     - spill unit tests bresp_error 27 and abort_held 7
     - pass
   * - B3
     - spill unit tests bresp_error and abort_held (wait bounded in turns)
     - pass
   * - B4
     - spill unit test bresp_error 1 in the coverage build
     - pass
   * - B5
     - spill unit test bresp_error 39
     - pass
   * - W1
     - DRAM arbiter unit test bresp_hold, refill unit test write_error, spill
       unit test bresp_error; random_mix 4, bresp_stale_block,
       spill_abandon_mcast
     - pass
   * - W2
     - refill unit test write_error, spill unit tests bresp_error and
       abort_held, bresp_refill_window (a spill load with the minimum refill
       pool)
     - pass
   * - W3
     - bresp_refill_window seed 2; refill unit tests abandon_mid_flight 3 and
       abandon_withdraw 1 with +READY=15 (port hold check)
     - pass
   * - W4
     - bresp_refill_window seed 3; refill unit tests write_error 1 and
       header_abandon 1 (port hold check)
     - pass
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
   * - E7
     - mcast_rate (groups of one); scheduler unit test relaunch_busy
     - pass

Multicast tests
---------------

Every multicast test runs the whole checking of the other tests, and its
traffic is paced on the egress bytes of all copies. Queues are those of the
standard setup (port p, class c owns queues 64p + 8c to 64p + 8c + 7).

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Traffic and setup
     - Checked
   * - mcast_basic
     - groups of one to seven random members on ports 0 to 4, a group naming
       queue 5 three times, a group with gaps between valid entries, a group
       with a copy on every port, a group with no valid entry. Multicast is 35%
       of the packets, mixed with unicast at 90% of 200 Gb/s, first 64-byte
       packets, then 64 to 1,500 bytes with ``QSTAT`` reads of member queues
       every 1 to 20 cycles, then 80 back-to-back seven-copy
       packets, then 40 packets with TLAST early or late, then 30%
       ``i_eg_tready`` low
     - counters at five quiescent points (``LEN_ERR_CNT`` and the
       corrections among them), per-queue statistics of every member, copies
       sent equal to copies admitted
   * - mcast_partial_drop
     - port 1 held. Queue 64 has a 12-cell limit, queues 65 and 66 run WRED
       with ``ECN_MODE`` set and half of the packets ECN-capable, and priority
       6 has a 600-cell pool that five or more copies of a jumbo packet
       overfill. Groups mix these queues, one names 64 twice and 65 once
     - counters and statistics after each of four rounds and after a partial
       release of port 1's credits. Fails without a pool, threshold or WRED
       drop or without a mark
   * - mcast_lossless_spilling
     - queues 8 and 9 (25 Gb/s) offered 40 Gb/s of lossy unicast so they
       spill. Lossy multicast to groups of both with a normal queue and with a
       lossless egress class, and lossless multicast (ingress class 11, with
       ``ICLASS_XOFF`` 1,100 so that three copies meet the pool rule) to the
       lossless queue and both spilling queues
     - order and bytes on every queue, no lossless cell in DRAM, the DRAM
       checks after the drain. Fails when either spilling queue had no
       multicast copy written to DRAM. At seed 1 the testbench gives two
       blocks that start segments with multicast copies only to queue 8
       instead of queue 9, and the run fails (listed as a known failure)
   * - mcast_reset
     - reset for 10 cycles while an egress beat is offered with multicast
       copies queued, with a multicast first beat in the first cycle after it
     - as the other reset tests, the held packet is discarded on its empty
       group, and traffic runs again after each reset
   * - mcast_group_commit
     - group 5 switches 24 times between queues 16 and 80 and queues 144, 208
       and 17, and each switch also sets the limit of queue 80 to 0 or back
       to 8,000. Each commit falls inside a burst of 16 back-to-back multicast
       packets of 64 to 256 bytes
     - from the egress stream, the copies of every packet against the
       specification: the group of the first beat's cycle, and the copy for
       queue 80 present only when decided before the commit that zeroes its
       limit. Fails unless half as many packets as commits straddle a commit
       and at least one loses its queue 80 copy that way
   * - mcast_rate
     - back-to-back 64-byte multicast packets with 7, 4, 2 and 1 copies,
       1,500-byte packets with 7 copies, and 64-byte packets with 7 copies
       each followed by a unicast packet
     - the ingress packet rate over 12,000 cycles against
       575 MHz / max(c, b), one more cycle per unicast packet, within 1%. The
       figure is printed
   * - mcast_rate_launch
     - every egress class owns 16 queues (``QBASE`` 16e, ``QCOUNT`` 16), every
       queue has a ``LIMIT`` of 0xFFFF and the pools are at their reset sizes.
       400 packets of 64 bytes for one group offered back to back, with
       ``i_eg_tready`` high and each MAC draining at its line rate, first to
       queues 300 and 600 before any range is committed, then with the ranges
       to queues 300 and 600, 301 and 302, 5 and 700, 300, 600 and 100, and
       seven queues on ports 0 to 5
     - the first beats of c-copy packets: packet i >= 2 no earlier than the
       last decision of packet i - 2, and the 400 packets over at most 399c
       cycles and at least 398c + 1. Only the second packet may follow the
       first sooner than c cycles, because two packets may wait for their
       decisions, so no further tolerance is given at either end. The cycles
       per packet and the first gap above c are printed

Reset tests
-----------

Every reset test asserts ``i_rst_n`` with traffic in flight and an egress beat
offered. The testbench checks in every reset cycle of every test that
``o_in_tready``, ``o_eg_tvalid``, ``o_apb_pready``, ``o_apb_pslverr``,
``o_pfc_xoff``, ``o_irq`` and every AXI valid and ready output are low, and
counts those cycles. The power-up cycle, in which the flops still hold their
start state, is checked in reset_outputs only, because a flop-driven output
that the reset has not yet reached may be high there.

The first beat of a packet is offered through the reset and after it, and an
APB read of a flop register (taken in turn from ``ID``, ``STATUS``,
``FREE_CELLS``, ``DESC_USED``, ``GLOBAL_CFG``, ``DESC_RESERVE``,
``POOL_SIZE[0]``, ``REFILL_POOL_SIZE``, ``PORT_CREDIT_INIT[1]`` and
``LEN_ERR_CNT``) starts in the first cycle after reset. The beat must be
refused in that cycle. ``o_apb_pready`` must be low in the setup phase and the
first two access cycles, and the read must complete in the third with the
reset value. Until a read of ``STATUS`` shows ``INIT_DONE``, which
must come within 1,100 cycles, ``o_in_tready`` and every AXI valid stay low and
``STATUS`` reads 0x2. On alternate resets a read of a random entry of the
``QCFG``, ``QSTAT``, ``MCAST`` or statistics window follows, which must wait,
read 0 and complete no earlier than ``INIT_DONE``, or a COMMIT, which must be
refused with ``PSLVERR``. Then
the shadowed registers above, ``QCFG`` and ``QSTAT_ONCHIP`` of an unused queue
and a random ``MCAST`` entry read their reset values, and the held beat is
taken no earlier than ``INIT_DONE``. The model and the testbench restart with
the block, so every later check covers the restart.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Reset
     - Traffic and setup
   * - reset_mid_traffic
     - 12 cycles
     - 70% load on every port, reset after 3,000 to 5,000 and 1,000 to 2,500
       cycles
   * - reset_pulse_traffic
     - 1 cycle
     - as reset_mid_traffic
   * - reset_mid_spill
     - 12 cycles
     - three queues spilling, reset with spill writes and refill reads both
       outstanding, twice
   * - reset_pulse_spill
     - 1 cycle
     - as reset_mid_spill
   * - reset_pulse_commit
     - 1 cycle
     - ``POOL_SIZE[0]``, ``DESC_RESERVE`` and ``GLOBAL_CFG`` written and
       committed under traffic, and reset in the commit's first active cycle,
       one cycle later, and 5 to 900 cycles later while ``COMMIT_BUSY`` is set
   * - reset_outputs
     - 2 to 7 cycles
     - ingress class 11 lossless in pool 3 with ``ICLASS_XOFF`` 4 and six cells
       held on a queue outside every class range, so its ``o_pfc_xoff`` bit is
       high, and ``o_irq`` high from ``COMMIT_DONE`` or ``LEN_ERR``. Four
       resets, each starting in the completing cycle of an APB access (a read
       of ``ID`` in its third access cycle, or a write of ``IRQ_ENABLE`` in its
       first). The reset check also covers the power-up cycle. It runs at
       three seeds, with two more random start states and once in four states
   * - sched_reset
     - 12 cycles
     - see Scheduler tests
   * - mcast_reset
     - 10 cycles
     - see Multicast tests

Random test
-----------

random_mix runs six phases of 10,000 to 20,000 cycles at 40% to 90% of
200 Gb/s, counted over every copy, and ends each phase at a drained point.
Spill is enabled on queues 0, 1, 8, 9, 72, 256, 257 and 264. Multicast is 30%
of the packets, to six groups of two to seven members that each hold one
spilling queue and to a group that names queue 200 twice. Groups with several
spilling members are left to mcast_lossless_spilling and spill_abandon_mcast,
because a block that starts a segment with multicast copies alone can fit more
than one of them (see DRAM slave and migration). Priority 3 of ports
1 and 2 is lossless in pool 2 (8,000 cells, ``ICLASS_XOFF`` 600), and its
multicast goes only to groups of three members or fewer. Queues 128 to 131 run
WRED with ``ECN_MODE`` set, and half of all packets are ECN-capable. Lengths
are 64 to 1,500 or 64 to 9,216 bytes, with 5% above 1,500. The DRAM slave
answers after 120 to 320 cycles. In each phase, at random, ``i_eg_tready`` is
low 0% to 30% of the cycles, port 4 is held, one DRAM error is armed (a data
beat, a header beat read once more, or a spill write that ends a segment), and
a commit under traffic turns spill of a queue on or off, reorders a group or
changes a WRED queue's limit.

Every packet and copy is judged by the model and the egress monitor as in the
other tests (order and bytes per queue, decisions, marks). At each drained
point the counters and the ``STATS_DROPS`` and ``STATS_MARKS`` of every queue
that took traffic are compared with the model, and at the end also
``STATS_PKTS`` and ``STATS_BYTES``, and every admitted copy must have left
once unless the model counts it as lost with a segment. The test fails unless
a multicast copy was written to DRAM. It runs at five seeds, and ``+DRAM_TRACE``
prints the queue, cell count and next block of every block decoded.

Tests not yet written or not in the list
----------------------------------------

The tests below are not yet written, or are written and listed in
``dv/tests/known_failures.txt`` until their feature lands. The review findings
R2 and R3 are covered by partial_block_flush and lossy_to_lossless_commit, and
R4 by incast_lossless_mcast_spill and incast_lossless_mcast7.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - multicast to a group that names a spilling queue twice
     - not judged, because the bus does not show which of the two copies
       reached DRAM when the queue starts to spill between them
