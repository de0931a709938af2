Shehnai-TM interface specification
==================================

Shehnai-TM is a shared-buffer traffic manager for six egress ports at 200 Gb/s
aggregate. Packets arrive from the forwarding pipeline as 64-byte cells, two per
beat, on a 1024-bit AXI4-Stream. Each packet is admitted against per-queue,
per-pool and per-ingress-class limits and stored in an on-chip buffer of 65,536
cells. Packets leave on a second 1024-bit AXI4-Stream under a three-level
scheduler of queues, classes and ports. Lossy queues that grow past their spill
threshold move their tail to DRAM through a 512-bit AXI4 master and are refilled
on chip ahead of the scheduler. Any ingress priority can be made lossless, and
lossless traffic is then protected by PFC and never written to DRAM. Firmware
configures the block over APB4, and every mode takes effect at a commit.

This document defines what is seen at the ports and registers. The block has
one clock (``i_clk``, 575 MHz) and one synchronous active-low reset
(``i_rst_n``). Every time in cycles refers to ``i_clk``.

Overview
--------

Ports 0 to 3 are 25GbE, port 4 is 100GbE and port 5 is the CPU port. Each port
has eight priorities. On the ingress side a port and priority form an ingress
class, numbered k = port x 8 + priority. On the egress side a port and class
form an egress class, numbered e = port x 8 + class. Egress class (p, c) owns a
contiguous range of queues.

A packet of L bytes occupies n = ceil(L / 64) cells and b = ceil(L / 128)
beats. A multicast packet is stored once and queued as one copy per member
queue, and its cells carry a reference count equal to the number of admitted
copies.

.. list-table:: Block constants
   :header-rows: 1
   :widths: 30 15 55

   * - Name
     - Value
     - Meaning
   * - ports
     - 6
     - egress and ingress ports 0 to 5
   * - classes
     - 48
     - ingress classes and egress classes, eight per port
   * - queues
     - 1,024
     - queue number ``qid`` 0 to 1,023
   * - service pools
     - 4
     - shared pools of the on-chip buffer
   * - WRED profiles
     - 4
     -
   * - multicast groups
     - 256
     - up to 7 copies per packet
   * - cells
     - 65,536
     - 64 bytes each
   * - descriptors
     - 65,536
     - one per queued copy
   * - packet length
     - 64 to 9,216 bytes
     - 1 to 144 cells, 1 to 72 beats
   * - DRAM block
     - 2,048 bytes
     - 32 slots of 64 bytes, written and read as four 512-byte bursts
   * - DRAM region
     - up to 2 GB
     - up to 1,048,576 blocks
   * - ``ADM_LAT``
     - 4 cycles
     - admission decision latency inside the block
   * - ``REL_LAT_MAX``
     - 8 cycles
     - launch to release visible at admission
   * - ``XOFF_LAT_MAX``
     - 8 cycles
     - class counter update to ``o_pfc_xoff`` change
   * - ``RELAUNCH_GAP``
     - 3 cycles
     - shortest spacing of two launches of one queue
   * - ``PAUSE_LAT``
     - 2 cycles
     - pause input to the last launch of a paused class
   * - ``CREDIT_LAT``
     - 3 cycles
     - credit return to the first launch that counts it
   * - ``INTERNAL_RESPONSE``
     - 16 cycles
     - the block's share of the PFC response, used in the headroom formula
   * - ``LANDING_RESERVE``
     - 160 cells
     - part of the refill pool kept for partly landed packets
   * - ``INIT_CYCLES``
     - 1,024 cycles
     - clear of the per-queue tables after reset
   * - ``LAUNCH_EG_MIN``
     - 9 cycles
     - launch to the first beat of the packet on the egress stream, at least
   * - ``LAUNCH_EG_MAX``
     - 13 cycles
     - launch to the first beat on an idle egress stream, at most
   * - ``EG_WINDOW_BEATS``
     - 16 beats
     - launched beats not yet sent below which a port may launch
   * - ``EG_PASS_BEATS``
     - 8 beats
     - launched beats not yet sent, with its own, up to which one lower packet may pass a
       pending strict port
   * - ``UCAST_DEC_OFFSET``
     - 1 cycle
     - first beat of a unicast packet to its decision, at the earliest
   * - ``MCAST_DEC_OFFSET``
     - 2 cycles
     - first beat of a multicast packet to the decision of its first copy, at
       the earliest

Ports
-----

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 28 6 8 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - clock, 575 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_in_tvalid``
     - in
     - 1
     - ingress beat valid
   * - ``o_in_tready``
     - out
     - 1
     - ingress beat accepted when high with ``i_in_tvalid``
   * - ``i_in_tdata``
     - in
     - 1024
     - two cells, bytes 0 to 63 are the first cell
   * - ``i_in_tkeep``
     - in
     - 128
     - ignored
   * - ``i_in_tlast``
     - in
     - 1
     - last beat of a packet
   * - ``i_in_tuser``
     - in
     - 40
     - ingress sideband, sampled on the first beat of a packet
   * - ``o_eg_tvalid``
     - out
     - 1
     - egress beat valid
   * - ``i_eg_tready``
     - in
     - 1
     - egress beat accepted when high with ``o_eg_tvalid``
   * - ``o_eg_tdata``
     - out
     - 1024
     - two cells of packet data
   * - ``o_eg_tkeep``
     - out
     - 128
     - valid bytes, all ones except on the last beat
   * - ``o_eg_tlast``
     - out
     - 1
     - last beat of a packet
   * - ``o_eg_tdest``
     - out
     - 3
     - egress port 0 to 5
   * - ``o_eg_tuser``
     - out
     - 12
     - egress sideband, constant over a packet
   * - ``i_credit_return``
     - in
     - 6
     - one bit per egress port, each cycle high returns one beat credit
   * - ``o_pfc_xoff``
     - out
     - 48
     - bit k = port x 8 + priority, XOFF for that ingress class
   * - ``i_pfc_pause``
     - in
     - 48
     - bit e = port x 8 + class, pause for that egress class
   * - ``o_axi_awvalid``, ``i_axi_awready``
     - out, in
     - 1, 1
     - DRAM write address handshake
   * - ``o_axi_awid``
     - out
     - 7
     - write ID
   * - ``o_axi_awaddr``
     - out
     - 40
     - byte address, 512-byte aligned
   * - ``o_axi_awlen``, ``o_axi_awsize``, ``o_axi_awburst``
     - out
     - 8, 3, 2
     - always 7 (8 beats), 6 (64 bytes) and INCR
   * - ``o_axi_wvalid``, ``i_axi_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``
     - out
     - 512, 64, 1
     - write data, strobes always all ones, last beat of a burst
   * - ``i_axi_bvalid``, ``o_axi_bready``
     - in, out
     - 1, 1
     - write response handshake
   * - ``i_axi_bid``, ``i_axi_bresp``
     - in
     - 7, 2
     - write response ID and status
   * - ``o_axi_arvalid``, ``i_axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``o_axi_arid``, ``o_axi_araddr``
     - out
     - 7, 40
     - read ID and byte address, 512-byte aligned
   * - ``o_axi_arlen``, ``o_axi_arsize``, ``o_axi_arburst``
     - out
     - 8, 3, 2
     - always 7, 6 and INCR
   * - ``i_axi_rvalid``, ``o_axi_rready``
     - in, out
     - 1, 1
     - read data handshake
   * - ``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``, ``i_axi_rlast``
     - in
     - 7, 512, 2, 1
     - read data beat
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_apb_paddr``
     - in
     - 20
     - byte address
   * - ``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``
     - in
     - 32, 4, 3
     - write data, byte strobes, protection (ignored)
   * - ``o_apb_prdata``, ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 32, 1, 1
     - read data, ready, error
   * - ``o_irq``
     - out
     - 1
     - level interrupt

On the stream and AXI channels no ready output depends combinationally on the
valid input of the same channel.

Every output is driven from a flop, except for the gates listed here. The
valids and readies of the egress stream and the DRAM master, ``o_apb_pready``
and every bit of ``o_pfc_xoff`` are their flops ANDed with ``i_rst_n`` (see
Egress stream, DRAM master and Reset and initialization), because a synchronous
reset clears the flops only at the end of the first reset cycle.
``o_in_tready`` is formed in its cycle from the fill of the beat FIFO, the
initialization state and, at a first beat, the ready of the packet request, so
that a first beat is never taken without its request while body beats keep
flowing. ``o_irq`` is the OR of ``IRQ_STATUS`` AND ``IRQ_ENABLE``, ANDed with
``i_rst_n``, because it must follow either register within one cycle (see
Interrupt). ``o_apb_pslverr`` is its flop ANDed with ``o_apb_pready``, so that
it is low outside the completing access cycle and in reset.

Ingress stream
~~~~~~~~~~~~~~

A beat is transferred in a cycle where ``i_in_tvalid`` and ``o_in_tready`` are
both high. The beats of one packet are contiguous on the stream, with no beat of
another packet between them, and ``i_in_tvalid`` may be low between two beats of
a packet. The packet ends at the beat with ``i_in_tlast`` high. The first beat of a packet is the
first transfer after reset or after a transfer with ``i_in_tlast`` high.

The sideband ``i_in_tuser`` is sampled on the first beat only and is ignored on
the other beats. Its fields are packed as follows.

.. list-table:: Ingress sideband (``in_user_t``)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``port``
     - [2:0]
     - ingress port, 0 to 5
   * - ``prio``
     - [5:3]
     - ingress priority, 0 to 7
   * - ``qid``
     - [15:6]
     - destination queue of a unicast packet
   * - ``mcast``
     - [16]
     - multicast packet, replicated to the members of ``group``
   * - ``group``
     - [24:17]
     - multicast group, 0 to 255, used when ``mcast`` is set
   * - ``length``
     - [38:25]
     - packet length in bytes, 64 to 9,216
   * - ``ecn_capable``
     - [39]
     - the packet may be ECN marked instead of dropped

Byte i of a packet is carried on beat floor(i / 128) in ``i_in_tdata`` bits
[8 x (i mod 128) + 7 : 8 x (i mod 128)]. The length comes from the sideband, so
``i_in_tkeep`` is ignored, and the data bytes past the length in the last beat
are don't care. A packet with a declared length of L bytes must end at beat
ceil(L / 128). Packets that end early or late are handled as errors (see
Errors).

The block decides a packet's admission in the cycles after its first beat (see
Admission and accounting). Beats of dropped packets are accepted and discarded.
``o_in_tready`` may be low in any cycle, for example while the copies of
earlier multicast packets are decided or while the cell buffer has no free
cell. It is low while ``i_rst_n`` is low and until ``INIT_DONE`` is set.

Egress stream
~~~~~~~~~~~~~

A beat is transferred in a cycle where ``o_eg_tvalid`` and ``i_eg_tready`` are
both high. Once ``o_eg_tvalid`` is high, the beat and its sideband stay
unchanged until accepted. A packet of L bytes is sent as ceil(L / 128) beats
with byte i in the same position as on ingress. ``o_eg_tkeep`` is all ones
except on the last beat, where its low (L mod 128) bits are set, or all 128 when
L mod 128 is 0. Bytes whose keep bit is low are undefined.

.. list-table:: Egress sideband (``eg_user_t``)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``qid``
     - [9:0]
     - queue the copy was sent from
   * - ``mark``
     - [10]
     - the copy was marked for congestion, so the egress pipeline sets ECN CE
   * - ``err``
     - [11]
     - the packet had a length error or a DRAM read error

``o_eg_tdest`` gives the egress port, which is the port of the egress class
that owns the queue. The sideband and ``o_eg_tdest`` are constant over all beats
of a packet. The block does not change packet bytes.

Packets start on the egress stream in the order they were launched. Up to two
packets are in progress at once, and they are always for different ports, so a
receiver must demultiplex by ``o_eg_tdest``. Of the two, the packet launched
first reads a beat out of the buffer whenever it has one ready, and the other
reads only in cycles in which the first has none. Beats are sent in the order
they were read, so after ``i_eg_tready`` was low a beat of the later packet can
be sent ahead of a beat of the earlier one. The beats of one port always form whole packets in
order, the packets of one port leave in the order they were launched, and the
packets of one queue appear in the order they were enqueued. A single packet is
read out of the buffer at up to one beat every two cycles, so ``o_eg_tvalid``
may drop between two beats of a packet, and beats held while ``i_eg_tready`` was
low may then be sent in consecutive cycles. Packets of n beats of one port alone
are read out at up to n beats every 2n - 1 cycles.

Every egress output is driven from a register except ``o_eg_tvalid``, which is
its register ANDed with ``i_rst_n``. The register alone would still be high in
the first cycle of a reset, and ``o_eg_tvalid`` must be low in every cycle in
which ``i_rst_n`` is low (see Reset and initialization).

Credits
~~~~~~~

Each egress port has a credit counter in beats. It starts at the port's
``PORT_CREDIT_INIT`` (128 after reset). A launch for the port subtracts the
packet's beats, and each cycle in which ``i_credit_return[p]`` is high adds one.
A port is launched only when its counter is at least the beats of the packet to
be sent, so the beats sent to a port and not yet returned never exceed its
initial credit. A return in cycle t counts for packets launched from cycle
t + ``CREDIT_LAT`` on, and a launch in cycle t is subtracted for every packet
launched after it. ``i_credit_return`` and ``i_pfc_pause`` are sampled every
cycle. A COMMIT that changes ``PORT_CREDIT_INIT`` adds the new value
minus the old one to the counter, which may then be negative. Note that a port
whose initial credit is below 72 beats can never send a 9,216-byte packet.

Priority flow control
~~~~~~~~~~~~~~~~~~~~~

``o_pfc_xoff[k]`` is the XOFF state of ingress class k. It is high only for a
lossless class whose shared usage has reached its XOFF threshold (see XOFF and
XON). The MAC builds the pause frames.

``i_pfc_pause[e]`` pauses egress class e when that class is lossless, that is
when bit c of ``CLASS_MODE[p]`` is set. Lossy classes ignore their pause bit.
When ``i_pfc_pause[e]`` is high in cycle t, no packet of class e is launched
from cycle t + ``PAUSE_LAT`` on. Packets already launched are sent whole.

DRAM master
~~~~~~~~~~~

The DRAM master is an AXI4 manager with 512-bit data and 40-bit addresses. It
has no AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION or user signals. Every burst is
INCR with eight beats of 64 bytes (512 bytes) and a 512-byte aligned address, so
no burst crosses a 4 KB boundary. ``o_axi_wstrb`` is always all ones.

.. list-table:: AXI ID plan
   :header-rows: 1
   :widths: 18 14 68

   * - Channel
     - ID
     - Use
   * - write
     - 0 to 31
     - spill block bursts, one ID per outstanding burst
   * - write
     - 64
     - free-list ring writes
   * - read
     - 0 to 63
     - refill bursts, the ID is the refill tag
   * - read
     - 64
     - free-list ring reads

IDs 32 to 63 and 65 to 127 on the write channel and 65 to 127 on the read
channel are never used. A response with an unused ID, or with an ID that has no
outstanding burst, is a protocol violation of the slave.

At most 32 spill write bursts and one free-list write burst are outstanding (AW
issued and B not yet received). At most 64 refill read bursts and one free-list
read burst are outstanding. W beats follow the AW order with no interleaving
between bursts, and the W beats of a burst are never presented before its AW
(they may be in the same cycle). ``o_axi_wlast`` is high on the eighth beat.

Write responses may return in any order across IDs. Read data may return in any
order across IDs and beats of different IDs may be interleaved. Within one ID
the AXI order holds. ``o_axi_bready`` is high from the cycle after
``INIT_DONE`` is set while the block is out of reset. ``o_axi_rready`` may be low for a few cycles while landing cells wait
for a bank. Any response other than OKAY is an error (see Errors).

Every output of the master is driven by a flop. The valid and ready outputs
are also gated by ``i_rst_n``, the only logic between their flops and the
ports, so that they are low from the first cycle of a reset (see Reset and
initialization), before a synchronous reset has reached the flops.

Before ``INIT_DONE``, and whenever no queue is spilling or refilling, the master
is idle with all valids low. The DRAM controller must be reset together with the
block, so that no response to a transaction from before a reset arrives after
it.

APB
~~~

The APB4 slave has 32-bit data and a 20-bit byte address. ``i_apb_paddr[1:0]``
and ``i_apb_pprot`` are ignored. A transfer completes in the access phase cycle
in which ``o_apb_pready`` is high.

The wait states of a transfer depend on its register class, as the table gives.
Cycle s is the setup phase (``i_apb_psel`` high, ``i_apb_penable`` low), the
access phase starts in cycle s + 1, and the transfer completes in the first
access cycle in which ``o_apb_pready`` is high. Flop registers are the mapped
words below offset 0x10000. The RAM windows are the mapped words of the
per-queue and multicast tables (``QCFG``, ``QSTAT``, ``MCAST`` and ``STATS``)
at 0x10000 to 0x4FFFF. Cycle h is the first cycle from s + 1 on in which
``INIT_DONE`` is set and ``COMMIT_BUSY`` is clear.

.. list-table:: APB completion by register class
   :header-rows: 1
   :widths: 46 18 12 24

   * - Transfer
     - ``o_apb_pready`` high
     - Wait states
     - ``o_apb_pslverr``
   * - read of a flop register (every access type)
     - cycle s + 3
     - 2
     - low
   * - accepted write of a flop register
     - cycle s + 1
     - 0
     - low
   * - write of a read-only flop register, refused COMMIT
     - cycle s + 1
     - 0
     - high
   * - read or write of an unmapped address (also inside 0x10000 to
       0x4FFFF), write to ``QSTAT`` or ``STATS``
     - cycle s + 1
     - 0
     - high
   * - read or write of ``QCFG`` or ``MCAST``
     - cycle h + 3
     - h - s + 2
     - low
   * - read of ``QSTAT`` or ``STATS``
     - cycle h + 3 to h + 16
     - h - s + 2 to h - s + 15
     - low

A RAM-window access holds ``o_apb_pready`` low while ``INIT_DONE`` is clear and
while ``COMMIT_BUSY`` is set. A read of ``QSTAT`` or ``STATS`` then waits for the
read port of the unit that holds the value (admission, the queue manager or the
statistics unit). Answers with PSLVERR are never held. The slave takes one
transfer at a time. A setup
phase may follow in the cycle after a completing access cycle, and the wait
states of back-to-back transfers are those of the table. ``o_apb_pready`` is low
while ``i_rst_n`` is low and outside the completing access cycle.

A read of a flop register takes its value in cycle s + 1. It returns the value
that the register holds in that cycle, so an event counted in cycle s or earlier
is in the value and one counted in cycle s + 1 or later is not. A clear-on-read
counter is cleared and a clear-on-read watermark restarts in cycle s + 1, as
described under Registers. A write of a flop register takes effect in cycle
s + 1, so a read whose setup phase follows the write's completing cycle returns
the written value.

An erroneous transfer has no effect and a read that ends with PSLVERR returns 0.
The read data of every transfer is cleared in its setup cycle, so no earlier
read's data can appear on ``o_apb_prdata`` when the transfer completes.
For writes, byte lanes with ``i_apb_pstrb`` low keep their value, and this also
holds for W1C and COMMIT. Reserved bits read as 0 and ignore writes. A read of a
shadowed register returns the shadow copy.

Interrupt
~~~~~~~~~

``o_irq`` is high while ``i_rst_n`` is high and any bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. It follows a change of either register within
one cycle.

Registers
---------

Registers are 32-bit words at byte offsets from the block's APB base. The
access types are listed below.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - read only, a write returns PSLVERR
   * - CoR
     - read only, cleared by a read
   * - RW
     - read and write, takes effect at once
   * - WO
     - write only, reads return 0
   * - W1C
     - a bit written with 1 is cleared, a bit written with 0 keeps its value
   * - S
     - shadowed, the write goes to the shadow copy and a read returns the
       shadow copy, the active copy changes only at a COMMIT

Counters marked CoR are 32 bits and saturate at 0xFFFF_FFFF. A read takes the
counter in the first cycle of its access phase (cycle s + 1 under APB). It
returns the value before any increment of that cycle, and that increment and
every later one are kept. A
watermark marked CoR restarts from the current usage when read. A watermark follows
the counter it tracks. A charge made by a decision in cycle t is in the watermark
by cycle t + ``ADM_LAT``, and a release leaves the counter no later than the
cycle from which decisions see it.

Global registers
~~~~~~~~~~~~~~~~

These registers are held in flops and take a transfer from the first cycle
after reset.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5348_5401
     - [31:0] block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0x0000_0002
     - [0] ``INIT_DONE``, [1] ``COMMIT_DONE``, [2] ``DRAM_LOST``,
       [3] ``COMMIT_BUSY``
   * - 0x008
     - ``COMMIT``
     - WO
     - 0
     - [0] ``COMMIT``, a write of 1 starts a commit
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [10:0] interrupt causes, see Interrupt causes
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [10:0] enable per cause
   * - 0x014
     - ``GLOBAL_CFG``
     - S
     - 0
     - [0] ``DYN_THRESH`` (1 dynamic, 0 static thresholds),
       [1] ``ECN_MODE`` (mark instead of WRED drop), [2] ``SPILL_EN``
   * - 0x018
     - ``DESC_RESERVE``
     - S
     - 1,024
     - [16:0] descriptors that lossy copies may not use
   * - 0x01C
     - ``PRIO_POOL``
     - S
     - 0
     - [2i+1:2i] service pool of ingress priority i, i = 0 to 7
   * - 0x020
     - ``DRAM_BASE_LO``
     - S
     - 0
     - [31:11] DRAM region base address bits 31 to 11
   * - 0x024
     - ``DRAM_BASE_HI``
     - S
     - 0
     - [7:0] DRAM region base address bits 39 to 32
   * - 0x028
     - ``DRAM_BLOCKS``
     - S
     - 0
     - [20:0] size of the DRAM region in 2 KB blocks
   * - 0x040
     - ``LEN_ERR_CNT``
     - CoR
     - 0
     - packets with a length error
   * - 0x044
     - ``QID_ERR_CNT``
     - CoR
     - 0
     - packets with a sideband field out of range
   * - 0x048
     - ``MCAST_DISCARD_CNT``
     - CoR
     - 0
     - multicast packets discarded before replication
   * - 0x04C
     - ``LOSSLESS_DROP_CNT``
     - CoR
     - 0
     - lossless copies dropped for lack of headroom
   * - 0x050
     - ``BRESP_ERR_CNT``
     - CoR
     - 0
     - write bursts with a response other than OKAY
   * - 0x054
     - ``RRESP_ERR_CNT``
     - CoR
     - 0
     - read bursts with at least one beat other than OKAY
   * - 0x058
     - ``DRAM_LOST_BLOCKS``
     - CoR
     - 0
     - DRAM blocks lost to errors
   * - 0x05C
     - ``FREE_CELLS``
     - RO
     - 65,536
     - [16:0] cells of the buffer not owned by any packet
   * - 0x060
     - ``DESC_USED``
     - RO
     - 0
     - [16:0] descriptors in use (D in the admission rules)
   * - 0x064
     - ``DRAM_FREE_BLOCKS``
     - RO
     - 0
     - [20:0] data blocks the DRAM block manager can hand out (see DRAM blocks)
   * - 0x068
     - ``BUF_STALL_CNT``
     - CoR
     - 0
     - cycles in which a cell write of ingress waits at the cell buffer while
       ``FREE_CELLS`` is below 2, counted one cycle later. It stays 0 while
       ``FREE_CELLS`` does not fall below 2

Pool and port registers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Pool and port registers
   :header-rows: 1
   :widths: 14 22 8 12 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080 + 4p
     - ``POOL_SIZE[p]``, p < 4
     - S
     - 0x3000
     - [16:0] cells of service pool p
   * - 0x090 + 4p
     - ``POOL_USED[p]``
     - RO
     - 0
     - [16:0] cells charged to pool p
   * - 0x0A0 + 4p
     - ``POOL_WMARK[p]``
     - CoR
     - 0
     - [16:0] highest ``POOL_USED[p]`` since the last read
   * - 0x0B0
     - ``REFILL_POOL_SIZE``
     - S
     - 4,096
     - [16:0] cells of the refill pool, ``LANDING_RESERVE`` included
   * - 0x0B4
     - ``REFILL_POOL_USED``
     - RO
     - 0
     - [16:0] cells charged to the refill pool
   * - 0x100 + 4x
     - ``CLASS_MODE[x]``, x < 6
     - S
     - 0
     - [7:0] bit i set makes priority i of port x lossless, for the ingress
       class and for the egress class of the same number
   * - 0x120 + 4x
     - ``PORT_CFG[x]``
     - S
     - 0x0800_0000
     - [0] ``STRICT`` (port level), [1] ``SHAPER_EN``,
       [31:16] ``QUANTUM`` in bytes
   * - 0x140 + 4x
     - ``PORT_CREDIT_INIT[x]``
     - S
     - 128
     - [15:0] initial credit in beats
   * - 0x160 + 4x
     - ``PORT_CIR[x]``
     - S
     - 0
     - [23:0] committed rate in bytes per cycle, 8.16 fixed point
   * - 0x180 + 4x
     - ``PORT_PIR[x]``
     - S
     - 0
     - [23:0] peak rate in bytes per cycle, 8.16 fixed point
   * - 0x1A0 + 4x
     - ``PORT_CBS[x]``
     - S
     - 0
     - [23:0] committed burst in bytes
   * - 0x1C0 + 4x
     - ``PORT_PBS[x]``
     - S
     - 0
     - [23:0] peak burst in bytes

Class and WRED registers
~~~~~~~~~~~~~~~~~~~~~~~~

Ingress class k = port x 8 + priority has four words at 0x200 + 16k. Egress
class e = port x 8 + class has six words at 0x600 + 32e. The remaining words of
each stride are unmapped.

.. list-table:: Class and WRED registers
   :header-rows: 1
   :widths: 17 20 8 12 43

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200 + 16k
     - ``ICLASS_XOFF[k]``
     - S
     - 0xFFFF
     - [15:0] XOFF threshold on shared usage, in cells
   * - 0x204 + 16k
     - ``ICLASS_XON[k]``
     - S
     - 0xFFFF
     - [15:0] XON threshold on shared usage, in cells
   * - 0x208 + 16k
     - ``ICLASS_HEADROOM[k]``
     - S
     - 0
     - [15:0] headroom in cells
   * - 0x20C + 16k
     - ``ICLASS_USAGE[k]``
     - RO
     - 0
     - [15:0] shared usage S_k, [31:16] headroom usage H_k
   * - 0x600 + 32e
     - ``ECLASS_QUEUES[e]``
     - S
     - 0
     - [9:0] ``QBASE``, first queue of the class,
       [26:16] ``QCOUNT``, number of queues, 0 to 1,024
   * - 0x604 + 32e
     - ``ECLASS_CFG[e]``
     - S
     - 0x0800_0000
     - [0] ``STRICT``, [1] ``SHAPER_EN``, [31:16] ``QUANTUM`` in bytes
   * - 0x608 + 32e
     - ``ECLASS_CIR[e]``
     - S
     - 0
     - [23:0] bytes per cycle, 8.16 fixed point
   * - 0x60C + 32e
     - ``ECLASS_PIR[e]``
     - S
     - 0
     - [23:0] bytes per cycle, 8.16 fixed point
   * - 0x610 + 32e
     - ``ECLASS_CBS[e]``
     - S
     - 0
     - [23:0] bytes
   * - 0x614 + 32e
     - ``ECLASS_PBS[e]``
     - S
     - 0
     - [23:0] bytes
   * - 0xC00 + 16w
     - ``WRED_MIN_TH[w]``, w < 4
     - S
     - 0
     - [15:0] cells
   * - 0xC04 + 16w
     - ``WRED_MAX_TH[w]``
     - S
     - 0
     - [15:0] cells
   * - 0xC08 + 16w
     - ``WRED_SLOPE[w]``
     - S
     - 0
     - [15:0] drop probability x 65,536 per cell above ``WRED_MIN_TH``

With the reset values no queue belongs to a class, so nothing is scheduled until
firmware writes the queue ranges. The ranges of different egress classes must
not overlap and must end at or below queue 1,023.

Per-queue tables
~~~~~~~~~~~~~~~~

The per-queue tables and the multicast table are held in RAM. The configuration
tables have a shadow bank and an active bank. All accesses in these windows
wait while ``INIT_DONE`` is clear or ``COMMIT_BUSY`` is set, and unmapped words
in their ranges are answered at once with PSLVERR (see APB). Every entry reads 0
after reset.

.. list-table:: Per-queue and multicast tables (q < 1,024, g < 256, i < 7)
   :header-rows: 1
   :widths: 19 18 8 55

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x10000 + 16q
     - ``QCFG_ADM[q]``
     - S
     - [15:0] ``MIN`` cells guaranteed, [31:16] ``LIMIT`` cells (static
       threshold)
   * - 0x10004 + 16q
     - ``QCFG_MODE[q]``
     - S
     - [3:0] ``ALPHA`` (signed, -8 to 7), [5:4] ``WRED_PROFILE``,
       [6] ``WRED_EN``, [7] ``SPILL_EN``, [8] ``STRICT``,
       [31:16] ``QUANTUM`` in bytes
   * - 0x10008 + 16q
     - ``QCFG_SPILL[q]``
     - S
     - [15:0] ``SPILL_TH`` cells, [31:16] ``SPILL_EXIT`` cells
   * - 0x1000C + 16q
     - ``QCFG_REFILL[q]``
     - S
     - [15:0] ``REFILL_TARGET`` cells, [23:16] ``DRAM_WEIGHT``
   * - 0x20000 + 16q
     - ``QSTAT_ONCHIP[q]``
     - RO
     - [16:0] on-chip cells charged to the queue (O_q), refill reservations
       included
   * - 0x20004 + 16q
     - ``QSTAT_MIN[q]``
     - RO
     - [16:0] cells charged to the queue's minimum (M_q)
   * - 0x20008 + 16q
     - ``QSTAT_DRAM[q]``
     - RO
     - [16:0] cells of the queue in DRAM, reads 0x1FFFF when the count is
       larger
   * - 0x2000C + 16q
     - ``QSTAT_STATE[q]``
     - RO
     - [1:0] migration state, 0 ``NORMAL``, 1 ``SPILLING``, 2 ``CLOSING``
   * - 0x30000 + 32g + 4i
     - ``MCAST[g][i]``
     - S
     - [31] ``VALID``, [9:0] ``QID`` of copy i of group g
   * - 0x40000 + 32q
     - ``STATS_PKTS_LO[q]``
     - RO
     - packets sent, bits 31 to 0
   * - 0x40004 + 32q
     - ``STATS_PKTS_HI[q]``
     - RO
     - packets sent, bits 63 to 32
   * - 0x40008 + 32q
     - ``STATS_BYTES_LO[q]``
     - RO
     - bytes sent, bits 31 to 0
   * - 0x4000C + 32q
     - ``STATS_BYTES_HI[q]``
     - RO
     - bytes sent, bits 63 to 32
   * - 0x40010 + 32q
     - ``STATS_DROPS[q]``
     - RO
     - copies dropped
   * - 0x40014 + 32q
     - ``STATS_MARKS[q]``
     - RO
     - copies admitted with a mark
   * - 0x40018 + 32q
     - ``STATS_WMARK[q]``
     - CoR
     - [16:0] highest ``QSTAT_ONCHIP[q]`` since the last read

A read of ``STATS_PKTS_LO`` or ``STATS_BYTES_LO`` captures the upper word of the
same counter. The next read of the matching ``_HI`` register of the same queue
returns the captured word, so the pair reads as one 64-bit value. A ``_HI`` read
without that preceding ``_LO`` read returns the live upper word.
``STATS_DROPS`` and ``STATS_MARKS`` wrap at 32 bits and set ``COUNTER_WRAP``
when they do. ``STATS_PKTS`` counts every packet sent on egress from the queue
and ``STATS_BYTES`` its length as sent. ``STATS_DROPS`` counts every copy
dropped by admission and every packet lost when a DRAM segment is abandoned.

Interrupt causes
~~~~~~~~~~~~~~~~

An event sets its bit in ``IRQ_STATUS`` whether or not it is enabled. When a
W1C write and a new event meet on one bit in the same cycle, the bit stays set.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE`` bits
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``LOSSLESS_DROP``
     - a lossless copy is dropped for lack of headroom
   * - 1
     - ``LEN_ERR``
     - a packet has a length error
   * - 2
     - ``QID_ERR``
     - a packet has a sideband field out of range
   * - 3
     - ``MCAST_DISCARD``
     - a multicast packet is discarded before replication
   * - 4
     - ``BRESP_ERR``
     - a write response is not OKAY
   * - 5
     - ``RRESP_ERR``
     - a read data beat is not OKAY
   * - 6
     - ``DRAM_POOL_EMPTY``
     - a DRAM block allocation finds the pool empty
   * - 7
     - ``DRAM_LOST``
     - a DRAM segment is abandoned and ``STATUS.DRAM_LOST`` is set
   * - 8
     - ``WATERMARK``
     - ``POOL_USED[p]`` becomes at or above ``POOL_SIZE[p]``, also when a
       COMMIT lowers ``POOL_SIZE[p]``
   * - 9
     - ``COUNTER_WRAP``
     - a per-queue statistics counter wraps
   * - 10
     - ``COMMIT_DONE``
     - ``STATUS.COMMIT_DONE`` rises after a commit

Commit
~~~~~~

Every register of type S has a shadow copy, written by APB, and an active copy,
used by the block. After reset both copies hold the reset value. A write of 1 to
``COMMIT[0]`` completes in cycle t and has the following effects.

#. In cycle t + 1 every flop shadow is copied to its active copy, and the
   per-queue configuration and multicast tables flip banks, so the former shadow
   bank becomes active. Every unit uses the new configuration from cycle t + 1,
   except the shaper buckets, whose values take the new rates and bursts from
   cycle t + 3 (see Shapers), and the DRAM arbiter, which still adds the old
   quantum when it moves on in cycle t + 1 (see DRAM arbitration).
#. ``COMMIT_BUSY`` is set and ``COMMIT_DONE`` is cleared in cycle t + 1.
#. The new shadow bank is refreshed from the new active bank in the background.
   ``COMMIT_BUSY`` is high for ``INIT_CYCLES`` + 1 cycles, from t + 1 to
   t + 1 + ``INIT_CYCLES``.
#. ``COMMIT_DONE`` is set, and ``IRQ_STATUS.COMMIT_DONE`` with it, in the cycle
   after the first cycle in which ``COMMIT_BUSY`` is clear and either ``DRAM_LOST`` is set or no
   ingress class that is lossless in the active configuration has cells in DRAM.

Because a class only reaches DRAM while it is lossy, the last condition waits
exactly for the classes made lossless by a commit. A COMMIT written while
``COMMIT_BUSY`` is set or before ``INIT_DONE`` is refused with PSLVERR and has
no other effect. A COMMIT written while ``COMMIT_BUSY`` is clear and
``COMMIT_DONE`` is still low is accepted.

Writes to flop shadows are accepted at any time, also while ``COMMIT_BUSY`` is
set, and take effect at the next COMMIT. Accesses to the per-queue
configuration and multicast tables wait until the refresh is done, so a write
made after a COMMIT always lands in the refreshed shadow bank.

A change of ``DRAM_BASE_LO``, ``DRAM_BASE_HI`` or ``DRAM_BLOCKS`` restarts the
DRAM block manager at the commit (see DRAM blocks). Firmware must make such a
change only while every queue is ``NORMAL`` and spill is off.

Admission and accounting
------------------------

Admission makes one decision per copy, one copy per cycle. A unicast packet has
one copy. A multicast packet has one copy for each ``VALID`` entry of its
group, requested in entry order. The decision is admit, admit with a mark, or
drop. A packet none of whose copies is admitted is discarded without writing a
cell.

Decision cycles
~~~~~~~~~~~~~~~

Every cycle is a decision slot, except that a read of the ``QSTAT`` window
takes the slot of one cycle during its APB access. Decisions take one slot
each, in the order in which first beats are accepted, and the decisions of two
packets never interleave. For a packet whose first beat is accepted in cycle t,
let e be the cycle of the last decision of the packet before it. The packet's
first decision is made in the first slot at or after max(t + d, e + 1), where d
is ``UCAST_DEC_OFFSET`` for a unicast packet and ``MCAST_DEC_OFFSET`` for a
multicast packet. Each further copy of a multicast packet takes the next slot.
A group with no ``VALID`` entry takes the slot of its first copy without a
decision, and that slot is its e.

The first beat of a packet is accepted at the earliest in the cycle of the last
decision of the packet two ahead of it, so at most two packets wait for
decisions at any time. A packet's first decision is therefore made at most 8
cycles after its first beat, not counting slots taken by ``QSTAT`` reads.
Packets discarded for a length or port error take no slot and do not count as
packets here.

Counters
~~~~~~~~

.. list-table:: Accounting state
   :header-rows: 1
   :widths: 10 60 30

   * - Symbol
     - Meaning
     - Register
   * - O_q
     - on-chip cells of queue q, whatever they are charged to, including refill
       reservations and popped cells that the spill engine has not yet read
     - ``QSTAT_ONCHIP[q]``
   * - M_q
     - cells of queue q charged to its minimum
     - ``QSTAT_MIN[q]``
   * - P_p
     - cells charged to service pool p
     - ``POOL_USED[p]``
   * - R
     - cells charged to the refill pool
     - ``REFILL_POOL_USED``
   * - S_k
     - shared usage of ingress class k, in physical cells
     - ``ICLASS_USAGE[k]``
   * - H_k
     - headroom usage of ingress class k, in physical cells
     - ``ICLASS_USAGE[k]``
   * - D
     - descriptors in use
     - ``DESC_USED``
   * - DQ_q
     - cells of queue q in DRAM, counted from their spill pop
     - ``QSTAT_DRAM[q]``
   * - DK_k
     - cells of ingress class k in DRAM
     - not visible

Queue, pool and refill counters are charged per copy, so a multicast packet
with three admitted copies of n cells adds 3n to the pools. Class counters S_k
and H_k count physical cells. They are charged once per packet, at its first
admitted copy, and released once, by the last of its copies to be launched or
popped by the spill engine.

Decision rules
~~~~~~~~~~~~~~

A request carries queue q, ingress class k = port x 8 + priority, n cells and
the ``ecn_capable`` bit E. The configuration is the active one in the cycle of
the decision. L is bit ``prio`` of ``CLASS_MODE[port]``, p is the pool that
``PRIO_POOL`` gives for ``prio``, and the queue's fields come from the active
bank of the per-queue table. The cycle of the decision is given in Decision
cycles. The first rule that applies decides.

#. If D >= 65,536 - (L ? 0 : ``DESC_RESERVE``), drop with reason ``DESC``.
#. If M_q < ``MIN``\ :sub:`q`, admit and charge ``MIN``.
#. If L is set, admit and charge ``POOL`` when S_k < ``XOFF``\ :sub:`k` and
   P_p + n <= ``POOL_SIZE``\ :sub:`p`. Otherwise admit and charge ``HDRM``
   when H_k + n <= ``HEADROOM``\ :sub:`k`. Otherwise drop with reason ``HDRM``,
   which also counts ``LOSSLESS_DROP_CNT`` and sets ``LOSSLESS_DROP``.
#. If L is clear and P_p + n > ``POOL_SIZE``\ :sub:`p`, drop with reason
   ``POOL``. This check applies with static and with dynamic thresholds.
#. If L is clear and O_q + n > T, where T is the queue threshold below, drop
   with reason ``THRESH``.
#. If ``WRED_EN``\ :sub:`q` is set and the WRED test below hits, a lossy copy is
   admitted with a mark and charged ``POOL`` when ``ECN_MODE`` and E are set,
   and is dropped with reason ``WRED`` otherwise.
#. Otherwise admit and charge ``POOL``.

A lossless copy admitted by rule 3 also takes the WRED test of rule 6 when
``WRED_EN``\ :sub:`q` is set. A hit only marks it, and only when ``ECN_MODE``
and E are set. A lossless copy is never dropped by WRED or by a queue
threshold. A copy admitted by rule 2 is neither tested by WRED nor marked.

The queue threshold T is ``LIMIT``\ :sub:`q` when ``DYN_THRESH`` is clear.
When it is set, T = F << ``ALPHA``\ :sub:`q` for ``ALPHA`` >= 0 and
T = F >> -``ALPHA``\ :sub:`q` for ``ALPHA`` < 0, where
F = max(0, ``POOL_SIZE``\ :sub:`p` - P_p) is the free space of the pool. The
shift is done without overflow.

With N queues of one ``ALPHA`` congested in one pool of B cells, their total
settles at N x aB / (1 + Na), where a = 2^``ALPHA``, within a few packets. The
split of that total between the queues depends on the order of arrivals and is
not bounded by the rule.

The WRED test uses profile w = ``WRED_PROFILE``\ :sub:`q` and the occupancy O_q
before this copy. The probability is 0 when O_q <= ``WRED_MIN_TH``\ :sub:`w`,
65,536 when O_q >= ``WRED_MAX_TH``\ :sub:`w`, and otherwise
min(65,535, (O_q - ``WRED_MIN_TH``\ :sub:`w`) x ``WRED_SLOPE``\ :sub:`w`). The
test hits when the LFSR value is below the probability.

The LFSR is 16 bits with polynomial x^16 + x^14 + x^13 + x^11 + 1 in Fibonacci
form. It shifts right, and the new bit 15 is s[0] xor s[2] xor s[3] xor s[5] of
the current state s. Reset loads 0xACE1. The LFSR advances once for every
decision, whatever its outcome and whether or not WRED is enabled, and a
decision uses the value before its own advance. The values used by the first
decisions after reset are 0xACE1, 0x5670, 0xAB38, 0x559C, 0x2ACE, 0x1567,
0x8AB3 and 0x4559.

.. list-table:: Decision codes
   :header-rows: 1
   :widths: 25 10 65

   * - Code
     - Value
     - Meaning
   * - decision ``DROP``, ``ADMIT``, ``MARK``
     - 0, 1, 2
     - outcome of the copy
   * - reason ``NONE``
     - 0
     - admitted
   * - reason ``DESC``, ``POOL``, ``THRESH``, ``WRED``, ``HDRM``
     - 1 to 5
     - drop by rules 1, 4, 5, 6 and 3
   * - reason 6
     - 6
     - reserved, never produced
   * - charge ``MIN``, ``POOL``, ``HDRM``, ``REFILL``
     - 0 to 3
     - what the copy is charged to, ``REFILL`` only for refilled packets

Every drop counts in ``STATS_DROPS`` of the copy's queue, and every mark in
``STATS_MARKS``.

Counter transitions
~~~~~~~~~~~~~~~~~~~

The counters change only by the events of the table below. Each cell names the
change to that counter, and an empty cell means no change. Here n is the cells
of the packet, u the cells of a packet that were never received, r the cells
reserved by a refill burst, m the cells that landed in it with a valid slot,
a the packets whose last cell is in it, and s the cells of popped copies that
the spill engine has read from the cell buffer for one block (see Spill
reads below). X_c is the counter the copy was charged to at admission (M_q,
P_p, nothing for ``HDRM``, R for ``REFILL``). Every
release uses the queue, class, pool and charge recorded at admission, whatever
the configuration has become.

.. list-table:: Transitions, event by counter
   :header-rows: 1
   :widths: 17 10 11 9 19 7 9 18

   * - Event
     - O_q
     - X_c
     - R
     - S_k, H_k
     - D
     - DQ_q
     - DK_k
   * - admit
     - +n
     - +n
     -
     - H_k +n for ``HDRM``, else S_k +n, first admitted copy only
     - +1
     -
     -
   * - launch, on-chip packet
     - -n
     - -n
     -
     - release n, last copy only
     - -1
     -
     -
   * - launch, refilled packet
     - -n
     -
     - -n
     -
     - -1
     -
     -
   * - early TLAST correction
     - -u
     - -u
     -
     - release u, once per packet
     -
     -
     -
   * - spill pop
     -
     -
     -
     - release n, last copy only
     - -1
     - +n
     - +n
   * - spill read, per block
     - -s
     - -s, by each copy's charge
     -
     -
     -
     -
     -
   * - refill reserve, per burst
     - +r
     -
     - +r
     -
     -
     -
     -
   * - refill commit, per burst
     - -(r-m)
     -
     - -(r-m)
     -
     - +a
     - -m
     - -m, by each cell's class
   * - segment abandoned
     - -(refill cells of q)
     -
     - -(refill cells of q)
     -
     -
     - set to 0
     - no longer trusted

A class release of x cells takes the cells from headroom first. With
h = min(H_k, x), H_k decreases by h and S_k by x - h. The refill cells of a
queue are the cells reserved for its bursts in flight and the landed cells of
its bursts and packets not yet appended to H. The last copy of a multicast
packet is the last of its copies to be launched or popped by the spill engine.
A refilled copy never releases class counters, because its class was released
at its spill pop. A drop changes no counter.

Spill reads
~~~~~~~~~~~

A copy popped by the spill engine stays on chip until the engine reads its
cells, and it stays charged to O_q and to its minimum or pool until then. The
pop itself moves the copy to DQ_q and DK_k, frees its descriptor and, for the
last copy, releases its class, so a popped cell that has not been read counts
in both O_q and DQ_q. Every spill read of a cell, whether the cell is staged or
dropped at an abandon, releases one cell of that copy from O_q and from the
counter it was charged to. A spilled copy is always charged to ``MIN`` or
``POOL``, because a lossless packet is never popped.

The reads are released in one event per block. The event of a block carries
the cells staged into it. It is made after the block's last read and before
the block is handed to the write side, whether or not the block is written
afterwards, so a block handed off and then lost with its segment has already
been released. A packet that continues from one block into the next is
therefore released in parts, each with the block that holds it, and the cells
of a packet whose rest waits for a later turn stay charged until that turn
reads them.

When a segment is abandoned, the cells read and not handed off are released in
up to two more events, both made before the spill engine reports the abandon,
so before ``STATUS.DRAM_LOST`` is set and before DQ_q is cleared. A turn that
is aborted by the abandon reads and drops every packet it popped, and its
event carries those cells together with the cells it had staged into the
block it was filling, which is never handed off. The rest of a packet left
part read by an earlier turn is then read and dropped by the abandon itself,
in its own event. No cell is read twice, because an aborted turn leaves no
part-read packet behind it.

Release visibility
~~~~~~~~~~~~~~~~~~

Decisions and releases meet in time, so their order is bounded rather than
exact. The launch cycle of a packet is the cycle in which the scheduler issues
its launch to the queue manager, which always accepts it. A decision made in
cycle t sees the charges of every earlier decision exactly, and sees every
release of a packet launched in cycle t - ``REL_LAT_MAX`` or earlier. Releases
of packets launched in the last ``REL_LAT_MAX`` - 1 cycles before t may or may
not be seen. This holds for the class release of a multicast packet too, which
is made by the launch or spill pop of its last copy. Every other counter event
(spill pop, spill read, refill reserve and commit, abandoned segment) is seen
by the decisions made ``REL_LAT_MAX`` cycles or more after it. The spill read
event of a written block is seen by every decision made in or after the cycle
in which the write address of the block's first burst is accepted on the AXI
port, because at least one register lies between the hand-off and the AXI
write address. The events of an abandon are seen by every decision made in or
after the cycle in which that abandon sets ``STATUS.DRAM_LOST`` and
``IRQ_STATUS.DRAM_LOST``, which comes at least two cycles after admission
takes the last of them. Every abandon sets both bits, also when they are
already set, so an abandon is seen on ``o_irq`` when ``IRQ_STATUS.DRAM_LOST``
has been cleared before it and is the only enabled cause pending. Any of these
events may be seen from the spill pop of the first packet whose cells it
releases. A reference model checks
every decision that does not depend on a release inside this window and, where
it does, accepts either outcome and follows the design.

The launch cycle is not seen at the ports, so it is bounded from the egress
stream. The first beat of a packet is sent no earlier than ``LAUNCH_EG_MIN``
cycles after its launch. When ``i_eg_tready`` is high in every cycle from the
later of the launch and the last beat of every packet launched before it, the
first beat is sent no later than ``LAUNCH_EG_MAX`` cycles after that later
cycle. Packets start on the egress stream in launch order, so a packet sent on
the egress stream more than ``LAUNCH_EG_MAX`` cycles after the last beat of
every packet that started before it, with ``i_eg_tready`` high from that last
beat to its own first beat, was launched no earlier than ``LAUNCH_EG_MAX``
cycles before its first beat.

The early TLAST correction of a packet is made before any of its copies is
queued. It may be seen by decisions from the cycle after its TLAST beat is
accepted, and it is seen by every decision made in or after the cycle in which
the first beat of any of its copies is sent on the egress stream or the first
DRAM write data beat carrying one of its cells is accepted.

XOFF and XON
~~~~~~~~~~~~

For a lossless ingress class k, ``o_pfc_xoff[k]`` is set when
S_k >= ``ICLASS_XOFF``\ :sub:`k`, cleared when S_k < ``ICLASS_XON``\ :sub:`k`,
and otherwise keeps its state. It changes within ``XOFF_LAT_MAX`` cycles of the
counter update that crosses the threshold. A charge made by a decision in cycle t
updates the class counter in cycle t + ``ADM_LAT``, so ``o_pfc_xoff`` shows a
crossing that the charge causes by cycle t + ``ADM_LAT`` + ``XOFF_LAT_MAX``. For a lossy class it is 0. A class
made lossy by a commit clears its XOFF within ``XOFF_LAT_MAX`` cycles of the
commit, and a class made lossless starts from its current S_k, and when S_k is
at or above ``ICLASS_XOFF`` its XOFF is set within ``XOFF_LAT_MAX`` cycles of the
commit. ``ICLASS_XON``
must not exceed ``ICLASS_XOFF``. Because releases take headroom first, S_k does
not fall while the class holds headroom cells, so an XOFF set by the threshold
stays set until the headroom has drained.

Headroom
~~~~~~~~

The headroom of a lossless class must hold everything that arrives between the
crossing of XOFF and the end of the peer's response. The worst case for cell
rounding is a 65-byte packet, which takes 85 bytes on the wire with preamble and
inter-frame gap and two cells in the buffer. With a port rate of B bytes per
second and a MAC pause delay of t_p, the headroom in cells is

   ``HEADROOM`` = 2 x ceil(B x (t_p + ``INTERNAL_RESPONSE``) / 85) + 2 x 144

where 2 x 144 covers one maximum packet in flight at each end of the link.
For port 5, B is the rate of the CPU port's link.
``INTERNAL_RESPONSE`` is 16 cycles (27.8 ns). It covers ``XOFF_LAT_MAX`` and the
beats that the block has accepted but not yet decided.

.. list-table:: Headroom at a pause delay of 1 us
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Port
     - B (bytes/s)
     - bytes in 1,027.8 ns
     - 2 x ceil(bytes / 85)
     - ``HEADROOM``
   * - 25GbE
     - 3.125 x 10^9
     - 3,212.0
     - 76
     - 364
   * - 100GbE
     - 12.5 x 10^9
     - 12,847.8
     - 304
     - 592

Buffer budget
~~~~~~~~~~~~~

Firmware must keep the configured totals within the buffer:

   sum of ``POOL_SIZE`` + ``REFILL_POOL_SIZE`` + sum over queues with
   ``MIN`` > 0 of (``MIN`` + 143) + sum of ``HEADROOM`` <= 65,536 - 174

Each charge type is bounded by its own term, because rule 4 checks the pool in
both threshold modes, a minimum can be overshot by at most one packet less one
cell, and refill reserves within its pool. A copy popped by the spill engine
keeps its charge until its cells are read (see Spill reads), so the rest of a
packet that waits on chip for a later spill turn stays inside its term. A
launch releases a copy before the dequeue reads its cells, and the 174 cells
held back from the buffer cover those cells. They are the cells of the egress
window, 2 x (``EG_WINDOW_BEATS`` + 71), because a cell is freed when it is
read, before its beat is sent, and the window never holds more than
``EG_WINDOW_BEATS`` + 71 launched beats that have not been sent. When the rule holds, every admitted
cell finds a free cell. The reset values of ``POOL_SIZE`` and
``REFILL_POOL_SIZE`` meet the rule (53,248 cells), but firmware that sets
minimums or headroom must check it again. When the rule is broken and the buffer runs out of cells,
``o_in_tready`` stays low until cells are freed and no data is lost.

Multicast
---------

A packet with ``mcast`` set is replicated to the queues named by the ``VALID``
entries of ``MCAST[group]`` in the active configuration of the cycle in which
its first beat is accepted. Entries are taken in index order, and two entries
may name one queue, which then receives two copies.

Every copy is decided by the decision rules with its own queue, in the cycles
given in Decision cycles. The group is read in the cycle in which the first
beat is accepted and its first ``VALID`` entry is picked in the next, so the
first copy is decided ``MCAST_DEC_OFFSET`` cycles after the first beat at the
earliest. This setup overlaps the decisions of the packets ahead. A group with
no ``VALID`` entry is discarded with no decision (see Errors). The early TLAST
correction of a multicast packet is made after the decision of its last copy.

The admitted copies share the packet's cells. Each cell is written with a
reference count equal to the number of admitted copies and is freed when the
last of them reads it, by the dequeue or by the spill engine. Every admitted
copy is queued as a separate packet on its own queue, in entry order, after the
packet's last beat has been written. A copy whose queue is ``SPILLING`` goes to
T like any arrival and can be written to DRAM, which reads its shared cells
once and frees them by the reference count. A copy of a lossless class stays on
chip like any lossless packet. On the egress stream every copy carries its own
queue in ``tuser`` and its own ECN mark.

A decision slot serves one unicast packet or one copy, so a multicast packet of
c copies uses c slots, and a packet of b beats holds the ingress stream for b
cycles. A traffic mix is sustained when, per cycle, its unicast packets plus c
for each multicast packet stay at or below one, and its beats stay at or below
one. 64-byte multicast packets offered back to back are accepted at one every c
cycles, which is 575 Mpps with one copy, 287.5 Mpps with two and 82.1 Mpps with
seven. Filling 200 Gb/s of egress with 64-byte copies takes 297.6, 148.8 and
42.5 Mpps. The setup cycles of a multicast packet add to its latency only when
the slot has no earlier decision to make.

Queues and migration
--------------------

Each queue is a FIFO of packets. Packets of a queue leave in the order they
were enqueued, and a packet is enqueued when its last beat has been written
(its declared last beat when TLAST comes late).
The queue is held in up to three parts, in this order: the on-chip list H, the
DRAM segment S and the on-chip staging list T. The scheduler launches only the
head of H. A queue with an empty H has no backlog for the scheduler, even when
S or T hold packets.

A packet whose last beat is transferred in cycle t (the beat with TLAST, or the
declared last beat when that comes first) is in H of a ``NORMAL`` queue by cycle
t + 10 + c + k, and its queue is backlogged for the scheduler from cycle
t + 12 + c + k. Here c is 0 for a unicast packet and the number of ``VALID`` group
entries for a multicast packet, and k is the place of the copy among the
admitted copies in entry order, from 1. The bound holds when the packet waits on
nothing else: admission takes its requests with no counter read or earlier
request ahead of them, the cell buffer takes its beats at once behind no
unwritten beat of an earlier packet, every copy of earlier packets has been
queued, and the queue manager has no migration command, refill append, status
read or shortage of descriptors ahead of the enqueue.

.. list-table:: Migration states
   :header-rows: 1
   :widths: 15 10 75

   * - State
     - Code
     - Parts in use
   * - ``NORMAL``
     - 0
     - H only, arrivals are appended to H
   * - ``SPILLING``
     - 1
     - H, S and T, arrivals are appended to T and the spill engine moves
       packets from T to S
   * - ``CLOSING``
     - 2
     - H, S and T, arrivals are appended to T and S drains into H

S holds everything the spill engine has taken from T and refill has not yet
appended to H. This includes popped packets whose cells are not yet staged,
staged cells, blocks being written and written blocks not yet committed by
refill.

Spill is enabled for queue q when ``GLOBAL_CFG.SPILL_EN`` and
``QCFG_MODE.SPILL_EN``\ :sub:`q` are both set. The transitions are evaluated
on the active configuration.

.. list-table:: Migration transitions
   :header-rows: 1
   :widths: 14 14 72

   * - From
     - To
     - Condition
   * - ``NORMAL``
     - ``SPILLING``
     - A lossy packet is enqueued, spill is enabled, O_q > ``SPILL_TH``\ :sub:`q`
       and four DRAM blocks can be allocated for a new segment. That packet is
       the first packet of T. Spill enable and O_q are those of the packet's
       admission decision, with O_q counted after its own charge.
   * - ``SPILLING``
     - ``CLOSING``
     - Any of these holds: O_q + DQ_q < ``SPILL_EXIT``\ :sub:`q`, spill is
       disabled, a block allocation finds the DRAM pool empty, or a spill pop
       finds at the head of T a lossless packet or a packet whose
       ingress class is lossless in the active configuration.
   * - ``CLOSING``
     - ``SPILLING``
     - A lossy packet is enqueued, T has not been spliced, spill is enabled,
       O_q > ``SPILL_TH``\ :sub:`q` (as for ``NORMAL``) and four DRAM blocks can
       be allocated. The segment continues where it stopped. When the head of
       T is lossless, the spill engine closes the queue again at its next pop.
       A splice that the spill engine issued for a queue that has become
       ``SPILLING`` again in the meantime is not carried out, and the queue stays
       ``SPILLING`` with its segment.
   * - ``CLOSING``
     - ``NORMAL``
     - S has drained. The blocks allocated ahead are returned, T is spliced
       after H, and later arrivals go to H.
   * - ``SPILLING`` or ``CLOSING``
     - ``NORMAL``
     - The segment is abandoned after a DRAM error (see Errors).

S has drained when no popped cell is unstaged, no write burst is outstanding,
every written block has been committed and no read of the queue is in flight. A
queue that is ``SPILLING`` with an empty S stays ``SPILLING`` until a condition
of the table holds. Firmware must set ``SPILL_EXIT`` at or below ``SPILL_TH``
and should set ``REFILL_TARGET`` below ``SPILL_TH``. Lossless packets are never
written to DRAM. A lossless packet in T waits there until S drains and T is
spliced.

Spill
~~~~~

The spill engine works on one queue at a time in turns. A turn fills one
block and continues into further blocks of the same queue while the DRAM
arbiter grants the queue again during the turn. A turn of a ``SPILLING`` queue
may start when T, together with the unstaged cells of a popped packet, holds at
least 31 cells (a block's worth), or when T or a popped packet is not empty and
refill has no written block of the segment left to read.

In a turn the engine first stages the rest of the packet it has popped, then
pops whole packets from the head of T and stages their cells in order into the
segment's current block. A packet may continue from one block into the next,
and then its remaining cells are staged in the next block. A block ends when
it is full, when T is empty and no popped cell is left, or when the queue has
left ``SPILLING`` and no popped cell is left. At its end the block is written,
with a valid count below 31 when it is not full (a short block). A full block
is followed at once by the next block of the turn when a continuation grant is
held. Otherwise the turn ends, and the next turn starts a new block.

While a turn runs, its queue has spill work for the arbiter (a continuation)
when all of these hold: no grant of any queue is held by the engine, the queue
has not left ``SPILLING`` during the turn, its segment is not being abandoned
and can still take blocks, and the cells of T at the start of the turn less
the cells taken since, together with the cells claimed for the current block,
are at least 62 (two blocks). Appends during the turn are not counted, so this
bound never exceeds T. The grant of a continuation is charged as a spill
block. A continuation held when the block ends short is dropped, and its
charge is kept. Once the queue has left ``SPILLING`` during a turn, the turn
pops no further packet, and a continued block only finishes the packets
already popped.

Every pop is checked by the queue manager in the cycle in which it takes the
head of T. The engine sends with each pop its room, the cells that the rest of
the current block and the blocks allocated ahead can still hold after every
packet popped before. The queue manager takes the head only when T is not
empty, the head's cells are at most the room, neither the packet nor its
ingress class in the active configuration is lossless, and the engine's stop
flag is clear. Otherwise T is left unchanged and the answer says which
condition failed. A lossless head sends
the queue to ``CLOSING``. A head that does not fit makes the engine allocate a
further block and pop again, and when no block can be allocated the queue goes
to ``CLOSING``, so a popped packet can always be finished. When the queue
leaves ``SPILLING``, the engine finishes the packets it has popped and writes
its last block at once as a short block. A popped packet that needs more than
one further block takes its turns while the queue is ``CLOSING``.

The engine pops without waiting for earlier packets to be staged, so several
popped packets of a turn can be between the queue manager and the staging
buffer. A pop request is held until the queue manager accepts it and is never
withdrawn. Beside it the engine drives a stop flag, which is not part of the
held request. Stop is set while the queue's segment is being abandoned or the
queue is leaving ``SPILLING``, and a pop accepted with stop set takes nothing.
The queue manager answers every pop two cycles after accepting it, with
whether the head was taken and its cells, and sends the descriptor of a taken
packet ``QM_LAUNCH_LAT`` cycles after accepting it. The engine raises the next
pop of its turn in the cycle of the answer to the one before, so every room
counts every packet taken before it. The engine stops popping when the cells
it has popped fill the current block (the current and the next block while a
continuation is held), when T is empty, at a lossless head, when the queue is
leaving ``SPILLING``, or when its segment is abandoned. At most one popped
packet therefore continues past the end of a block. With a continuation held,
a full block is written as soon as its cells have been staged, and pops still
in flight belong to the next block. A turn ends only after every pop it raised
has been answered and every packet it took has reached the staging buffer or,
at an abandon, has been dropped.

The queue manager accepts a pop in a cycle without a launch, at least three
cycles after the last pop of the same queue. A launch of the queue may come
one or two cycles after a pop of it, and a pop one or two cycles after a
launch, because H and T are separate lists and the dequeue side bypasses its
own writes of the two previous cycles. A pop and an enqueue of the same queue
in one cycle are applied dequeue side first. A pop is not accepted while a
splice or abandon of its queue waits in the queue manager, and the spill
engine sends neither for a queue in a turn.

Within a turn the engine takes at most one packet every three cycles (0.333
packets per cycle) and stages at most one cell per cycle. The next packet is
taken in the cycle of the last read of the one before. The cells of a packet
past its first pair follow its links, one cell buffer round trip per pair, and
each read request leaves the engine from a register a cycle after it is
formed. When the last cell of a packet waits for its link, the next packet is
taken at once and its reads go out during the wait. The waiting cell keeps its
slot, so cells are still staged in queue order. Between two blocks of a
continued turn the staging pauses for about eleven cycles, for the last cells
to land, the read release, the hand-off, the store of the queue's state and the
opening of the next block, and pops pause for about
three. A block that ends a turn costs about 22 cycles more, for the arbiter's
next grant and the load of the queue's state. The table gives the rate of one
queue whose T holds more than two blocks, measured over 15,000 cycles with the
queue manager always ready. A pop waits for a cycle without a launch, so
launches of other queues lower these rates, and a queue that is launched while
it spills is popped at most once between two of its launches.

.. list-table:: Spill rate of one queue
   :header-rows: 1

   * - Packet
     - Cells per cycle
     - Packets per cycle
     - Measured by
   * - 64 bytes (one cell)
     - 0.322
     - 0.322
     - ``make test UNIT=spill TEST=stream SEED=3 SIM_ARGS=+CELLS=1``
   * - 65 bytes (two cells)
     - 0.610
     - 0.305
     - ``make test UNIT=spill TEST=stream SEED=5 SIM_ARGS="+CELLS=2 +LAST=1"``
   * - 129 bytes (three cells)
     - 0.563
     - 0.188
     - ``make test UNIT=spill TEST=stream SEED=7 SIM_ARGS="+CELLS=3 +LAST=1"``

A segment is a chain of blocks. The spill engine allocates four blocks when the
segment starts and allocates block i + 4 before it writes the header of block i,
so every header can name the block four places later. When that allocation
fails, block i is written with ``AHEAD_VALID`` clear and the queue goes to
``CLOSING``. After a header with ``AHEAD_VALID`` clear the segment takes no
further block, so a re-spill fills only the blocks already allocated and the
queue closes again at the first pop that they cannot hold. Every block, short
or full, is written as four bursts at block offsets 0, 512, 1,024 and 1,536, in
that order.

Block format
~~~~~~~~~~~~

A block has 32 slots of 64 bytes, slot s at byte offset 64s, so burst j carries
slots 8j to 8j + 7. Slot 0 is the header. Slots 1 to ``COUNT`` hold cells, in
queue order, and each cell slot holds the 64 bytes of one cell. Slots past
``COUNT`` are written as zero. Bit positions are within the 512-bit header slot,
with bit 0 in byte 0.

.. list-table:: Block header
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Bits
     - Meaning
   * - ``COUNT``
     - [4:0]
     - cell slots in use, 1 to 31
   * - ``AHEAD_VALID``
     - [5]
     - ``AHEAD_BLOCK`` holds a block of the segment
   * - ``AHEAD_BLOCK``
     - [25:6]
     - index of the block four places later in the segment
   * - ``SLOT[i]``, i = 1 to 31
     - [15i + 31 : 15i + 17]
     - entry for cell slot i
   * - reserved
     - [31:26], [511:497]
     - zero

.. list-table:: Slot entry
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - ``EOP``
     - [0]
     - the cell is the last cell of its packet
   * - ``LAST_BYTES``
     - [6:1]
     - bytes in the last cell, 1 to 63, or 0 for 64, zero when ``EOP`` is clear
   * - ``MARK``
     - [7]
     - the packet's mark
   * - ``ERR``
     - [8]
     - the packet's error flag
   * - ``ICLASS``
     - [14:9]
     - the packet's ingress class

``MARK``, ``ERR`` and ``ICLASS`` repeat the packet's values in every slot of the
packet, and the entries past ``COUNT`` are zero. A packet of c cells whose last
cell holds l bytes has 64 (c - 1) + l bytes.

Refill
~~~~~~

Refill serves every ``SPILLING`` or ``CLOSING`` queue whose segment holds
written blocks. It reads the blocks in segment order and each block's bursts in
order. A block is read only after all four of its write responses have
returned. Refill issues the next burst of queue q when all of these hold:

* the cells of H plus the cells reserved for and landed from q's uncommitted
  bursts are below ``REFILL_TARGET``\ :sub:`q`,
* q has fewer than 16 bursts issued and not yet committed,
* a refill tag is free,
* the burst's landing cells can be reserved.

A burst reserves r = 7 cells for burst 0, whose first beat is the header, and
r = 8 cells for bursts 1 to 3. Every beat but the header is written to a cell
when it arrives, in whatever order the bursts return. Bursts of a queue commit
in the order they were issued, each as soon as all its beats have landed and
the burst before it has committed. At commit the cells past ``COUNT`` are
freed, the packets whose ``EOP`` is in the burst are appended to H in slot
order, and the counters change as the transition table says. A packet whose
cells span bursts is appended at the commit of the burst that holds its last
cell. When the last burst of a block commits, the block is returned to the free
list. A header read again after a failure keeps the place of its first read in
the block's burst order and in the commit order, and bursts issued after the
first read are not read again.

A refill tag is reused only after its burst has committed, or for a flushed
read after its last beat. No tag waits for a burst that is not yet issued, so
refill makes progress with any number of spilling queues.

A refilled packet keeps its bytes, queue, mark and error flag. It is charged to
the refill pool until it is launched and it is never lossless.

The landing reserve prevents a deadlock in which partly landed jumbo packets of
several queues fill the ordinary part of the refill pool and none can complete.
An ordinary reservation is made while R + r <= ``REFILL_POOL_SIZE`` -
``LANDING_RESERVE``. When it fails for a queue that has committed the first
cells of a packet but not its last cell, that queue may take the loan, provided
no other queue holds it, R <= ``REFILL_POOL_SIZE`` - ``LANDING_RESERVE`` and
none of its bursts is issued and not committed. The loan holder reserves while
R + r <= ``REFILL_POOL_SIZE`` and only when none of its bursts is issued and not
committed, so it has at most one. It keeps the loan until a commit leaves it
with no packet partly committed, or until its segment is abandoned. ``LANDING_RESERVE`` is 160 cells, the slots of the 20
bursts that one 144-cell packet can touch, so the holder can always complete
its packet. The cells it used leave R when that packet is launched, after
which the next queue can take the loan. ``REFILL_POOL_SIZE`` must be at least
288 cells while any queue has spill enabled.

Refill decides a burst of queue q in the cycle in which it reads
``QCFG_REFILL[q]`` for it, and takes ``REFILL_TARGET``\ :sub:`q` and
``REFILL_POOL_SIZE``, for the loan as well, from the configuration active in
that cycle, also when a COMMIT completes in it. The burst's read is presented
on the AR channel at the earliest 8 cycles after the decision. Admission checks
the reservation under the configuration active when it takes it, so a COMMIT
in between can refuse a burst that refill allowed. A refused burst takes no
tag and no loan, leaves R and q's bursts unchanged, and is answered to the DRAM
arbiter as an unused grant. q is evaluated again at its next grant.

DRAM blocks
-----------

The DRAM region starts at the address given by ``DRAM_BASE_HI`` and
``DRAM_BASE_LO`` and spans ``DRAM_BLOCKS`` blocks of 2 KB. Its top
G = ceil(``DRAM_BLOCKS`` / 512) blocks hold the free-list ring, and the first
N = ``DRAM_BLOCKS`` - G blocks hold data. Data block i is at base + 2,048 i. The
ring is an array of 512 G 32-bit block indices starting at base + 2,048 N,
entry j at offset 4j. With ``DRAM_BLOCKS`` = 0 no block can be allocated.

The block manager hands out blocks from three sources, in order of preference:

#. blocks never used since the manager started, from a counter running from 0
   to N - 1,
#. a head cache of 1,024 indices, refilled by 512-byte reads of 128 ring
   entries,
#. when the ring is empty, the tail cache directly.

Freed blocks enter a tail cache of 1,024 indices. The tail cache writes 128
indices at a time to the ring with one 512-byte burst. At most one ring write
and one ring read are outstanding. The ring tail advances only when a ring write
returns OKAY, and the ring head advances when a ring read is issued. Every ring
burst is at an offset that is a multiple of 512 bytes within the ring. The
manager starts at reset and again at a commit that changes the region, with the
counter at 0 and empty caches and ring.

Indices of a ring read in flight count in the head cache, and indices of a ring
write stay in the tail cache until its response, so an allocation that finds
only such indices waits for the burst. Blocks taken directly from the tail cache
are the most recently freed. A ring write is issued once 128 indices of the
tail cache are not in a write, and never into the slot of a ring read in
flight. At a restart, bursts in flight finish their handshakes at the old
addresses. Their responses are ignored, except that an error still counts in
``BRESP_ERR_CNT`` or ``RRESP_ERR_CNT``, and their indices are not counted in
``DRAM_LOST_BLOCKS``.

``DRAM_FREE_BLOCKS`` counts the blocks that the manager can still hand out:
those left to the counter, in the head cache (with a ring read in flight), in
the ring and in the tail cache (with a ring write in flight). It is N after a
start, falls by one at each allocation and by 128 when a ring burst's indices
are discarded, and rises by one for each block returned. Each change shows in
the cycle after the allocation, the free handshake or the failing response.
When no segment exists and nothing is in flight, ``DRAM_FREE_BLOCKS`` plus
every block counted in ``DRAM_LOST_BLOCKS`` since the start equals N. It reads
0 while ``DRAM_BLOCKS`` is 0 and, after a COMMIT that completes in cycle t and
changes the region, from t + 2 to t + 6, and N from t + 7.

The DRAM pool is empty when the counter, the head cache, the ring and the tail
cache are all empty. An
allocation that finds the pool empty sets ``DRAM_POOL_EMPTY``, and the queue
that asked closes. Blocks allocated ahead are returned to the tail cache when
their segment drains or is abandoned.

DRAM arbitration
~~~~~~~~~~~~~~~~

The block manager's ring bursts have priority over queue traffic. Queues with
DRAM work share the bursts by deficit round robin in queue order, with a quantum
of 4 x ``DRAM_WEIGHT``\ :sub:`q` bursts (a weight of 0 counts as 1). A refill
burst costs one burst and a spill block costs four. The arbiter stays on a queue
while its deficit covers the queue's next operation, serving refill bursts
before spill blocks. When the deficit does not cover it, the deficit grows by
the quantum and the arbiter moves on. A queue with no DRAM work has its deficit
cleared, and a queue whose work only waits for a busy engine keeps its deficit. One grant is outstanding at a time, and the arbiter stays on a queue
until the unit it granted answers. The queue in a spill turn has spill work
only while the turn can take a continuation (see Spill), and a grant of it
continues the turn into the next block. The spill engine holds at most one
grant beside its turn, of another queue or a continuation, and shows no spill
work while it holds one. A grant answered as unused is not charged,
that unit is not granted again in the same visit, and the arbiter moves on
unless the queue's other operation is covered.

The deficit grows by the quantum of the configuration that is active in the
cycle in which the arbiter moves on, which is the cycle in which the visit's
last grant is answered when the visit made one. After a COMMIT that completes
in cycle t, moving on in cycle t + 1 still adds the old quantum, and from
t + 2 on the new one is added. A queue that is the only one with DRAM work is
left and taken again each time its deficit falls short, so the same holds for
it.

Protocol rules from the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The migration protocol and the queue manager pipeline were model-checked at
small sizes, and the rules below come from those runs. A block counts as
written only when its own write responses and those of every earlier block of
the segment have returned, and refill reads a block only after the header that
names it has been committed. When a segment is abandoned, the spill turn of
that queue ends as well, and every packet the spill engine has popped but not
yet staged is dropped and counted with the segment. A splice and a spill pop are
never issued for one queue in the same cycle. Every state read of the queue
manager sees the writes of the two cycles before it, in addition to
operations on the same queue in the same cycle, which are applied dequeue side
first.

Scheduler
---------

The scheduler launches at most one packet per cycle. A launch takes the head
packet of a queue's H and sends it to the port of the queue's egress class. The
scheduler has three levels: queues within an egress class, classes within a
port, and ports.

Queue level
~~~~~~~~~~~

Egress class e owns the queues ``QBASE``\ :sub:`e` to
``QBASE``\ :sub:`e` + ``QCOUNT``\ :sub:`e` - 1. A queue outside every range is
never launched. A queue is backlogged when its H holds a packet. Every class
with a backlogged queue keeps one candidate queue, chosen as soon as the class
has none. Strict queues (``STRICT`` set
in ``QCFG_MODE``) are chosen ahead of weighted queues, lowest index first.
Weighted queues share by deficit round robin with their ``QUANTUM``, and the
round-robin order is increasing queue number, wrapping within the range. A
queue is launched at most once every ``RELAUNCH_GAP`` cycles.

Class level
~~~~~~~~~~~

A class is eligible in the first pass when it has a candidate, is not paused,
and either its shaper is disabled or both its CIR and PIR buckets are
non-negative. It is eligible in the second pass when it has a candidate, is not
paused, its shaper is enabled, its PIR bucket is non-negative and its CIR bucket
is negative. A class is paused when it is lossless and its bit of
``i_pfc_pause`` is set.

Each port holds at most one selection and one look-ahead, which becomes the
selection when the selection is launched. A port never launches in two
consecutive cycles. A port without a selection selects among its
eight classes in the first pass, and when none is eligible there, in the second
pass. In each pass strict classes (``ECLASS_CFG.STRICT``) come first, lowest
index first, and weighted classes share by deficit round robin with
``ECLASS_CFG.QUANTUM``. A strict class that holds the port's selection or waits
for its next candidate keeps its precedence, so no class below it is selected,
as a look-ahead or otherwise, until it is selected again. The held selection names the class, its candidate queue
and the bytes of that queue's head packet, so the credit check uses the exact
packet length. A held selection is dropped, with no deficit or bucket charged,
when its class becomes paused or its PIR bucket becomes negative, and the port
then selects again. A held selection or a candidate is not replaced when a
child of higher precedence becomes eligible, so such a child waits for at most
one packet at the queue level and two at the class level (the held selection
and the look-ahead). A look-ahead is dropped together with the held
selection.

Port level
~~~~~~~~~~

A port is eligible when it holds a selection, its credit counter is at least
the beats of the held packet, its shaper is disabled or it did not launch in the
two previous cycles, the queue's ``RELAUNCH_GAP`` has passed, the port
did not launch in the previous cycle, its shaper allows it, and the egress
window has room. The port shaper passes are the same as the class passes, with
``PORT_CFG.SHAPER_EN`` and the port buckets. Among eligible ports, the first
pass is served before the second. In each pass strict ports
(``PORT_CFG.STRICT``) come first, lowest index first, and weighted ports share
by deficit round robin with ``PORT_CFG.QUANTUM``. For a launch in cycle t, both
the eligibility of a port and the pending state below read its credit counter
with the returns up to cycle t - ``CREDIT_LAT`` and every launch before t.

The egress window holds the beats of every packet launched and not yet sent on
the egress stream, whatever its port. It has room while it holds fewer than
``EG_WINDOW_BEATS`` beats, so it never holds more than ``EG_WINDOW_BEATS`` + 71.
The block may also hold every launch back while seven launched packets wait to
start their reads, which happens only with packets of one or two beats. The
window holds back every port alike and packets start on the egress stream in
launch order, so when the stream is slower than the ports' demand the ports are
served in the order of the rules above, and their bytes on the egress stream
follow their weights and their buckets. The bytes a port has sent trail the
bytes it has launched by at most the window.

A strict port is pending while it has a backlogged class that is not paused and
is within its shapers, and its credit counter covers its held packet, or is
positive when it holds none. A port below it is a weighted port or a strict port
of higher index. While a strict port is pending but not eligible, because it
launched in the previous cycle (or in either of the two previous cycles when its
shaper is enabled), waits for its next selection or for its queue's
``RELAUNCH_GAP``, or the window has no room, at most one packet of the ports
below it is launched, and only when the window holds at most ``EG_PASS_BEATS``
beats with that packet. The wait ends when the strict port launches or is no
longer pending. Because packets start on the egress stream in launch order, the
first packet that a strict port launches after the first cycle t of a span in
which it stays pending is preceded on the egress stream by at most the beats in
the window in cycle t, which are at most ``EG_WINDOW_BEATS`` + 71, and
``EG_PASS_BEATS`` more, of packets of the ports below it. The bound is in beats
only. The time these beats take also depends on the launch of the last of them,
whose first beat is sent ``LAUNCH_EG_MIN`` to ``LAUNCH_EG_MAX`` cycles after it
on an idle stream.

A launch charges the packet's bytes to the deficits of its queue, class and
port, and to the CIR and PIR buckets of its class and of its port where their
shapers are enabled. It subtracts the packet's beats from the port's credits,
clears the class's candidate and the port's held selection, and releases the
packet's counters.

Deficit round robin
~~~~~~~~~~~~~~~~~~~

The same procedure is used at all three levels. A child is a queue, a class or
a port. Its size is the bytes of the packet it would send (the head packet of a
queue, the candidate's head packet for a class, the held packet for a port). A
quantum of 0 counts as 65,536 bytes. Every weighted child has a deficit, and
every set of children has a pointer. Both start at 0 after reset. A selection
runs as follows.

.. code-block:: text

   if an eligible strict child exists:
       select the eligible strict child with the lowest index
   else:
       repeat:
           c = first eligible weighted child at or after pointer (wrapping)
           if deficit[c] >= size(c):
               pointer = c
               select c and stop
           deficit[c] = deficit[c] + quantum[c]
           pointer = the child after c (wrapping)

At the launch of a packet of s bytes through a weighted child c, deficit[c]
decreases by s. When c has nothing left to select after the launch (a queue
with an empty H, a class without a backlogged queue, a port without a
backlogged class), deficit[c] is cleared. Deficits added while searching are
kept even when the selection is later dropped. The pointer of a class's queue
set stays within its range, and a commit that moves the range restarts it at
``QBASE``.

A child whose next packet is not yet known, because it is held, was launched in
the previous cycle (a shaped port also in the cycle before), waits for its queue's ``RELAUNCH_GAP`` or waits for its next
candidate, keeps its place in the round. When the loop reaches it, the first
eligible child that already covers its packet is selected, no quantum is added
and the pointer stays. When no eligible child covers, a port that launched in
the previous cycle or waits for its queue's ``RELAUNCH_GAP`` is waited for, and
so is a port that waits for its next selection, for up to 8 cycles. After that
the round goes on without it. The class level always waits.

Shapers
~~~~~~~

Every egress class and every port has a CIR bucket and a PIR bucket. A bucket
holds a signed byte count in 8.16 fixed point. Each cycle it gains its rate
(``CIR`` or ``PIR``) and is then capped at its burst (``CBS`` or ``PBS``)
times 65,536. A launch in cycle t subtracts the packet's bytes times 65,536
from the buckets' values of cycle t + 2 on, so their value of cycle t + 1 has
gained the rate only. A class or port is within its shaper for a launch in
cycle t when its buckets are non-negative in cycle t - 1. A bucket is non-negative
when its sign bit is clear. Buckets start at 0
after reset. While a shaper is disabled, its buckets still fill but are not
charged. A commit's new rates are first added to the bucket values of cycle
t + 3, where t is the cycle in which the commit completes (see Commit), and that
value is the first capped at the new burst, so a bucket above its new cap is cut
to it then. The shapers register their rates and bursts ahead of the bucket
update, which keeps the configuration inputs off it.

A port whose shaper is enabled does not launch in the two cycles after a
launch, and a class launches again only after its queue's dequeue event, so
every launch through a shaper sees the charges of all earlier launches through
it. Over any span a shaped class or port therefore launches at most its rate
times the span, plus its burst, plus one packet. A charge is skipped while the
bucket is more than 2^24 bytes in debt (its two upper bits are 10) in the cycle
of the launch, which a CIR bucket can reach only when a port or class is held
in the second pass for over 700,000 cycles with its CIR far below its PIR.

A shaped weighted port holds its rates within 1% only while its buckets do not
reach their caps as it waits for its turn. With the egress stream as the
bottleneck, its ``CBS`` and ``PBS`` must be at least its rate times two more
cycles than the stream takes to send the other weighted ports' quanta, one
9,216-byte packet of each of them and ``EG_WINDOW_BEATS`` + 71 beats. The same holds for a shaped
weighted class with the quanta of the other weighted classes of its port.

For example, a class limited to 25 Gb/s needs a rate of
(3.125 x 10^9) / (575 x 10^6) = 5.4348 bytes per cycle, which is 0x05_6F4E in
8.16 fixed point.

Commit and the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~

A commit drops every candidate and held selection with no charge, and keeps the
deficits and bucket values. Every field, the queue ranges and every queue's
``STRICT`` and ``QUANTUM`` included, takes effect in cycle t + 1 (see Commit), so
no selection made from t + 1 on uses an old value. Each queue keeps exactly one
deficit, also when the commit moves it into the range of another class, and the
selections of that class use it from t + 1 on.

A queue-level selection that is under way at the commit keeps the quanta it has
added and the pointer it has moved up to cycle t, and the next selection of its
class goes on from there with the new values. A selection may have made any
number of its steps by cycle t, including none or all of them. A queue-level
selection that starts after the commit waits until every packet launched up to
cycle t + 1 has had its dequeue event, so no selection passes over a queue whose
next packet is not yet known. A packet launched in cycle t + 1 was selected in
cycle t and is charged as it was selected.

Two departures from the kept deficits are allowed. A quantum that the deficit
round robin adds to a queue passed over before the commit may be its old or its
new ``QUANTUM``, and a queue made strict loses its deficit when its H next
empties, as a weighted queue does. The commit sets ``COMMIT_BUSY`` and
``COMMIT_DONE`` as for every other table.

Requests that meet
------------------

Where two requests meet on one address or resource in the same cycle, the
outcome is as follows.

.. list-table:: Concurrent requests
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - enqueue and launch on one queue
     - Both take effect. The launch takes the head the scheduler saw and the
       enqueued packet goes to the tail. When the queue held one packet, that
       packet leaves and the new one becomes the head.
   * - launch and spill pop, or launch and refill append, on one queue
     - Both take effect. They act on different ends of the queue.
   * - enqueue and a migration change on one queue
     - The packet goes to the part of the queue that the new state uses, and
       the order H, S, T holds. An enqueue in the cycle of a splice goes after
       the spliced T.
   * - two decisions in consecutive cycles on one queue, pool or class
     - The second sees the first exactly.
   * - decision and release on one counter
     - As the release visibility bound says.
   * - credit return in the launch cycle of the port
     - Both apply, so the counter changes by 1 minus the packet's beats.
   * - credit return or launch in the cycle a COMMIT changes
       ``PORT_CREDIT_INIT``
     - All apply.
   * - pause rising in the launch cycle of its class
     - The launch proceeds and the packet is sent whole.
   * - COMMIT during traffic
     - A copy is decided under the active configuration of its decision cycle,
       and every field it uses comes from that one configuration.
   * - COMMIT while the spill engine pops a packet of a class made lossless
     - A pop before the commit's first active cycle uses the old mode. The
       popped cells count in DK_k, so ``COMMIT_DONE`` waits for them.
   * - COMMIT that changes ``DRAM_WEIGHT`` of the queue the DRAM arbiter is on
     - The queue keeps its deficit. When the arbiter moves on, the deficit grows
       by the new quantum, unless that happens in the commit's first active
       cycle (see DRAM arbitration).
   * - APB write to a flop shadow while ``COMMIT_BUSY`` is set
     - Accepted, written to the shadow only.
   * - APB access to a RAM table while ``COMMIT_BUSY`` is set
     - Waits until the refresh is done.
   * - APB read of a counter while it is updated
     - Returns the value before or after the update.
   * - APB read of a CoR counter or watermark updated in the read's first
       access cycle or in its wait states
     - Returns the value before those updates, and they are kept.
   * - W1C write and a new event on one ``IRQ_STATUS`` bit
     - The bit stays set.
   * - re-spill while refill of the same segment is in flight
     - The segment continues and refill keeps reading it in order.
   * - block freed and block allocated in one cycle
     - Both take effect, the order of indices in the caches is free.
   * - launch and an enqueue-side operation on one queue's H in one cycle
     - Only the dequeue event is sent to the scheduler, and it describes H
       after both operations.

Errors
------

.. list-table:: Error cases
   :header-rows: 1
   :widths: 28 44 28

   * - Case
     - Outcome
     - Counted and signalled
   * - sideband length outside 64 to 9,216 bytes
     - packet discarded with no decision
     - ``LEN_ERR_CNT``, ``LEN_ERR``
   * - sideband port 6 or 7
     - packet discarded with no decision
     - ``QID_ERR_CNT``, ``QID_ERR``
   * - multicast group with no ``VALID`` entry
     - packet discarded with no decision
     - ``MCAST_DISCARD_CNT``, ``MCAST_DISCARD``
   * - TLAST on beat c before the declared last beat
     - packet closed at TLAST with 128c bytes, cells never received released
       by an early TLAST correction per admitted copy, ``err`` set on egress
     - ``LEN_ERR_CNT``, ``LEN_ERR``
   * - TLAST after the declared last beat
     - beats past the declared length discarded, packet sent with its declared
       length and ``err`` set
     - ``LEN_ERR_CNT``, ``LEN_ERR``
   * - lossless copy with no headroom
     - copy dropped (rule 3)
     - ``LOSSLESS_DROP_CNT``, ``STATS_DROPS``, ``LOSSLESS_DROP``
   * - descriptors exhausted
     - copy dropped (rule 1)
     - ``STATS_DROPS``
   * - no free cell in the buffer
     - ``o_in_tready`` low until cells are freed, nothing lost
     - ``BUF_STALL_CNT``
   * - RRESP not OKAY on a data beat (any beat but the first of burst 0)
     - cells land, every packet with a cell from that beat has ``err`` set
     - ``RRESP_ERR_CNT``, ``RRESP_ERR``
   * - RRESP not OKAY on the header beat (first beat of burst 0)
     - burst read once more with the same tag, and when the header beat fails
       again the segment is abandoned. Of the second read only the header beat
       is used, and an error on another of its beats counts in
       ``RRESP_ERR_CNT`` and sets no ``err``
     - ``RRESP_ERR_CNT`` per burst, ``RRESP_ERR``, ``DRAM_LOST``
   * - BRESP not OKAY on a spill burst
     - segment abandoned, as for an unrecoverable header
     - ``BRESP_ERR_CNT``, ``BRESP_ERR``, ``DRAM_LOST``
   * - BRESP not OKAY on a ring write
     - its 128 indices are discarded and the ring tail does not advance
     - ``BRESP_ERR_CNT``, ``DRAM_LOST_BLOCKS`` +128, ``BRESP_ERR``
   * - RRESP not OKAY on a ring read
     - its 128 indices are discarded
     - ``RRESP_ERR_CNT``, ``DRAM_LOST_BLOCKS`` +128, ``RRESP_ERR``
   * - DRAM pool empty
     - spilling queues close, arrivals stay on chip under the normal
       thresholds
     - ``DRAM_POOL_EMPTY``
   * - APB access to an unmapped address, write to a read-only register,
       refused COMMIT
     - no effect
     - PSLVERR

A packet with several sideband errors is counted once, by the first of length,
port and multicast group.

A segment is abandoned at most once. When a header beat of a segment whose
abandon has already begun (by a failing write response of the segment or by
another header that failed twice) fails again, nothing more is abandoned. Its
read is discarded like any other read in flight of the segment, and the
failing read still counts once in ``RRESP_ERR_CNT``.

A segment that is abandoned ends at once, in the following steps.

#. The queue's reads in flight are flushed. Their data is discarded on arrival
   and their tags are reused after the last beat.
#. The refill cells of the queue (reservations, landed cells and cells of
   packets not yet appended) are freed and released from O_q and R.
#. The blocks allocated ahead and not yet written are returned to the block
   manager, and so is the block being staged. Every block of the segment that
   was written, or whose staging had ended, and not yet committed is counted in
   ``DRAM_LOST_BLOCKS``. Writes of these blocks that were issued before the
   abandon are completed with all four bursts, and no burst of a block whose
   first burst was not issued is issued after it. Responses of its outstanding
   writes are ignored apart from error counting. The spill engine sees a
   failing write response two cycles after the block receives it, so a first
   burst that it issues in those two cycles counts as issued before the
   abandon. Such a burst can still wait behind earlier bursts on the write
   address channel, and its bound is counted in spill bursts (AWID 0 to 31).
   Let F be the cycle in which the first failing response of the segment is
   taken (``BVALID`` and ``BREADY`` high, ``BRESP`` not OKAY). Of the spill
   bursts whose address is presented for the first time (``AWVALID`` high
   with that address) after F, in the order in which they are presented, a
   first burst of a block of the abandoned segment (an address at the start
   of its 2 KB block) is never later than the fourth. The last such burst is
   issued in cycle F+2. Ahead of it can be the burst in the second place of
   the two-entry address buffer in F, the burst waiting in the spill
   engine's address register in F and a burst issued in F, at most two of
   these three because the buffer takes no burst in a cycle in which it
   starts full, and a burst issued in F+1.
#. No refill read of the queue is presented for the first time after the cycle
   of the failing response, and a read that was waiting then is withdrawn. A
   read whose ``ARVALID`` is already high in that cycle stays presented until
   it is accepted, because AXI does not let ``ARVALID`` fall before
   ``ARREADY``, and its data is discarded as for a read in flight. In the four
   cycles after a failing write response of a spill burst, no refill read of
   any queue is presented for the first time.
#. The packets that the spill engine has popped and not yet staged are
   dropped with the segment. Their cells that were not yet staged are still
   read by the spill engine and discarded, so each drops one reference as a spill read does, and a cell
   shared with another multicast copy stays with that copy. These reads are
   released from O_q and the copies' charges before ``STATUS.DRAM_LOST`` is
   set (see Spill reads).
#. Every packet of S that is not appended to H is counted once in
   ``STATS_DROPS`` of the queue, including the packets the spill engine has
   popped and a packet whose cells span blocks, and DQ_q is cleared. A burst
   whose commit completes during the abandon appends its packets to H, and they
   are not counted.
#. T is spliced after H, and the queue is ``NORMAL``.
#. ``STATUS.DRAM_LOST`` and ``IRQ_STATUS.DRAM_LOST`` are set.

While ``STATUS.DRAM_LOST`` is set the class DRAM counters DK_k are not
trusted, and ``COMMIT_DONE`` does not wait on them. In the first cycle in
which ``STATUS.DRAM_LOST`` is set and every DQ_q is zero, every DK_k is cleared
and ``STATUS.DRAM_LOST`` clears. DK_k never falls below zero.
``IRQ_STATUS.DRAM_LOST`` stays set until software clears it.

Reset and initialization
------------------------

``i_rst_n`` is sampled at the rising edge of ``i_clk`` and must be held low
for at least one cycle. Reset returns every register, shadow and active copy to
its reset value and clears all control state. The counters, credit counters,
buckets, deficits, LFSR and migration states start again, and the DRAM block
manager restarts with an empty pool state. Packets held on chip or in DRAM are
lost and are not counted. RAM contents are not reset and are cleared by the
initialization below.

While ``i_rst_n`` is low no port accepts a transfer. ``o_in_tready``,
``o_eg_tvalid``, ``o_apb_pready``, every AXI valid and ready output,
``o_pfc_xoff`` and ``o_irq`` are low.

A setup phase in the first cycle after reset is taken. An access to a flop
register then completes with the wait states given under APB, an access to a
RAM window waits, ``o_in_tready`` is low and the AXI master is idle. The
block then clears its per-queue and multicast tables in ``INIT_CYCLES``.
``STATUS.INIT_DONE`` rises within 1,100 cycles of the end of reset. From then
on ``o_in_tready`` may rise, RAM-window accesses complete and commits are
accepted.

The forwarding pipeline, the MACs, the DRAM controller and the APB requester
must be reset together with the block, and the APB requester drops a transfer
that a reset cuts. Then no partial ingress packet, credit or AXI response
from before a reset arrives after it, and each MAC restarts its credit count at
the reset value of ``PORT_CREDIT_INIT``. A packet cut on egress by a reset is
discarded by the MAC.

Firmware rules
--------------

The block relies on firmware for the following. When one of them is broken, the
guarantees of this specification no longer hold.

* The configured totals meet the buffer budget.
* ``ICLASS_XON`` <= ``ICLASS_XOFF`` for every class, and ``HEADROOM`` follows
  the headroom formula for every lossless class.
* A service pool that carries a lossless class carries no lossy class, and the
  sum over its lossless classes of (``ICLASS_XOFF`` + 144) x c does not exceed
  its ``POOL_SIZE``, where c is the largest number of ``VALID`` entries of a
  group that carries traffic of those classes (1 without multicast, 7 when not
  known). Otherwise the pool can fill before a class reaches XOFF, because the
  pool is charged per copy while S_k counts physical cells, and that class then
  uses its headroom while its XOFF is still low.
* When lossless classes carry multicast, the buffer budget also holds with
  each ``HEADROOM`` counted c times. Every copy takes a descriptor while H_k
  counts physical cells, so without this the descriptors can run out while
  headroom remains, and lossless copies are dropped by rule 1.
* ``SPILL_EXIT`` <= ``SPILL_TH`` for every queue with spill enabled.
* ``REFILL_POOL_SIZE`` >= 288 while any queue has spill enabled.
* Egress class queue ranges do not overlap and end at or below queue 1,023.
* ``PORT_CREDIT_INIT`` covers the largest packet sent on the port, up to 72
  beats.
* ``DRAM_BLOCKS`` <= 1,048,576, the region lies below 2^40, and the region is
  changed only while every queue is ``NORMAL`` and spill is off.
* ``PIR`` >= ``CIR`` and ``PBS`` >= ``CBS`` for every enabled shaper.
