# Shehnai-TM

Shehnai-TM is a 200 Gb/s shared-buffer traffic manager in synthesizable SystemVerilog. Packets arrive as
64-byte cells, two per beat, on a 1024-bit AXI4-Stream, are admitted against per-queue, per-pool and
per-ingress-class limits, are held in a 4 MB on-chip cell buffer, and leave on a second 1024-bit
AXI4-Stream under a three-level scheduler. Lossy queues that grow past their spill threshold move their
tail to DRAM through a 512-bit AXI4 master and are refilled on chip ahead of the scheduler. Firmware
configures the block over APB4, and every mode takes effect atomically at a commit. The block runs on
one 575 MHz clock, and the reference flow is ASAP7.

```
                     +-------------+      +-------------------------------+
 ingress stream ---->| ingress,    |----->|          cell buffer          |<-----------+
 (1024 bit, tuser)   | replication |      | 32 banks x 2048 cells, links, |            |
                     +------+------+      | counts, free FIFOs            |            |
                            |             +---+-----------+---------------+            |
                     request| decision        |spill read |pairs          ^ reads      |refill
                     +------v------+      +---v---+       |        +------+------+     |write
   o_pfc_xoff <------+  admission  |<-----+ spill |       |        |   dequeue   |-----+--> egress
                     | counters,   |      +---+---+       |        | 2 walks     |     |    stream
                     | DRAM counts |<-+       |blocks     |        +------^------+     |
                     +------+------+  |   +---v---------+ |               |descriptor  |
                            |         +---+ DRAM arbiter|<+--refill-+      |            |
                            v descriptor  | AXI4 master |           |  +---+-------+    |
                     +-------------+      +---+---------+    +------+--+ scheduler |    |
                     |queue manager|<--+      |     ^        | refill  | queue,    |<-- i_credit_return
                     | H, S, T     |   |   DRAM (512 bit)    | engine  | class,    |<-- i_pfc_pause
                     +------+------+   |      |              +----+----+ port,     |
                            |          |  +---v-----------+       |    | shapers   |
                            +----------+  | block manager |<------+    +-----------+
                                          +---------------+
                     registers (APB4, shadow and active), statistics, interrupts
```

## Features that work

- Ingress stream with sideband checks: length outside 64 to 9,216 bytes and ports 6 and 7 are discarded
  and counted, TLAST early closes the packet and releases the cells never received, TLAST late discards
  the extra beats, and the error flag reaches the egress stream.
- Multicast replication to up to seven queues per group (256 groups): a packet of c copies takes c
  decision slots, with the group-table read and copy setup overlapped with the packet ahead, cells
  stored once with a reference count, the ingress class charged once per packet and released by the
  last copy to leave, copies on spilling queues sent to DRAM from the shared cells, and lossless copies
  kept on chip.
- Admission with one decision per cycle: descriptor reserve, per-queue minimum guarantees, four service
  pools, static and dynamic thresholds, PFC headroom with XOFF/XON hysteresis (headroom released
  first), WRED with ECN marking, the refill pool with its landing reserve, per-queue and per-class DRAM
  counts, and the whole counter transition table.
- Cell buffer of 65,536 cells in 32 single-port banks with per-bank free FIFOs, reference counts and a
  late five-to-three bank select, plus a spill read, a refill write, a refill free and commit links.
- Queue manager with 65,536 descriptors, the H and T lists of every queue, conditional spill pops
  checked against the engine's room and the active lossless modes, close, splice and abandon, refill
  appends, and same-queue bypass on both sides.
- Migration to DRAM: the spill engine keeps several popped packets of a turn in flight, continues a
  turn into the next block of its queue on a further grant, and writes 2 KB
  blocks as four 512-byte bursts with up to 32 writes in flight, refill keeps 64 reads in flight,
  reorders them in the cell buffer and commits in order, the block manager keeps its free list in DRAM
  behind two 1,024-entry caches, and the arbiter shares DRAM among queues by weight. Re-spill while
  refill is in flight, closing on a lossless class at the pop, COMMIT_DONE waiting on DRAM cells of
  classes made lossless, BRESP and RRESP errors with segment abandon (the queue's refill reads
  withdrawn three cycles after a failing write response, and no block of the segment written after
  it), and an empty DRAM pool all work. `DRAM_FREE_BLOCKS` gives the blocks the manager can hand out.
- Three-level scheduler: strict priority and deficit round robin over queues, classes and ports, PFC
  pause gating of lossless classes within two cycles, CIR and PIR token buckets for 48 classes and 6
  ports, and exact credit check with the head packet's beats. Per-queue STRICT and QUANTUM and the
  class queue ranges take effect in the cycle after a commit.
- Egress window: a port may launch while fewer than 16 launched beats wait for the egress stream, and
  the older of the two packets in progress takes every beat it has ready, so port shares, port shapers
  and strict ports hold when TREADY throttles the stream. A strict port that wakes waits behind at
  most 95 beats of lower ports.
- Registers: the full map with shadow and active copies, commit with a background refresh of the
  per-queue tables, INIT_DONE, COMMIT_DONE, DRAM_LOST, interrupts and clear-on-read error counters.
- Per-queue statistics (packets, bytes, drops, marks, watermarks) with LO/HI capture and COUNTER_WRAP,
  and the pool WATERMARK cause.
- RAM wrappers that pack narrow arrays several entries to a register-file word through the write mask
  (2,069 register-file macros at full size instead of 4,687).

## Measured results

Throughput is measured at the egress stream with one MAC model per port draining at its line rate
(ports 0 to 3 at 25 Gb/s, port 4 at 100 Gb/s) and counting 20 bytes of wire overhead per packet. The
DRAM model serves 44.5 bytes per cycle. The simulation figures are from the regression of this state
of the design in one run of `.ci/run`, seed 1 unless the command names another.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 64-byte packets | 200 Gb/s, no drops | 199.93 Gb/s, no drops | `make test UNIT=top TEST=line_rate_64` |
| Throughput, 65-byte packets | 200 Gb/s, no drops | 199.93 Gb/s, no drops | `make test UNIT=top TEST=line_rate_65` |
| Throughput, 66-byte packets | 200 Gb/s, no drops | 199.97 Gb/s, no drops | `make test UNIT=top TEST=line_rate_66` |
| Throughput, 129-byte packets | 200 Gb/s, no drops | 200.02 Gb/s, no drops | `make test UNIT=top TEST=line_rate_129` |
| Throughput, 1,500-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_1500` |
| Throughput, 9,216-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_9216` |
| Throughput, size mix | 200 Gb/s, no drops | 199.57 Gb/s, no drops | `make test UNIT=top TEST=line_rate_mix` |
| Throughput, 64, 65 and 66-byte packets, three queues spilling on port 5 | 200 Gb/s, no drops | passes, no drops, 4,619, 9,229 and 9,120 cells written to DRAM in the window | `make test UNIT=top TEST=line_rate_64_spill` (and `_65_spill`, `_66_spill`) |
| Lossless 5-to-1 incast | no lossless drop | 0 drops, 34 XOFF edges timed against the model | `make test UNIT=top TEST=incast_lossless` |
| Headroom for 65-byte packets at 100 Gb/s | no lossless drop | 592 cells needed and held | `make test UNIT=admit TEST=headroom_65b` |
| Lossless 5-to-1 incast with multicast and spill running | no lossless drop, XOFF within 8 cycles | 0 drops in 1,205 lossless copies, 24 XOFF crossings, XOFF at most 0 cycles after the counter update | `make test UNIT=top TEST=incast_lossless_mcast_spill` |
| Queue below its guarantee | never drops | no drop | `make test UNIT=top TEST=guarantee_under_aggressor` |
| Queue below its guarantee, multicast and spill running | never drops | no drop | `make test UNIT=top TEST=guarantee_under_aggressor_mcast_spill` |
| Dynamic-threshold settling | within 1% of the pool | every point settles within its tolerance | `make test UNIT=top TEST=dt_settle` |
| Multicast packet rate, 64 bytes | the specification's budget, one packet per c decision cycles | 82.18 Mpps with 7 copies (575.2 million copies per second), 143.75 with 4, 287.55 with 2, 575.00 with 1 | `make test UNIT=top TEST=mcast_rate` |
| Multicast egress, 64-byte copies | 200 Gb/s | 200.00 Gb/s with groups of one, 199.36 with groups of two, 199.85 with groups of seven | `make test UNIT=top TEST=mcast_rate` |
| DWRR queue shares | within 2% in every 200,000-cycle window | 0.9913 to 1.0100 of weight | `make test UNIT=top TEST=dwrr_shares` |
| DWRR queue shares, 1,024 queues backlogged | within 2% in every window | 0.9871 to 1.0128 of weight, seeds 1 and 2 | `make test UNIT=top TEST=sched_1024_queues` |
| DWRR port shares, egress throttled, 1:2:4:8 and 3:1 | within 2% in every window | 0.9976 to 1.0064 of weight over both weight sets, seeds 1 to 3 | `make test UNIT=top TEST=dwrr_shares_port` |
| Strict port, egress throttled | served first; a waking strict port behind at most 95 lower beats | no lower packet between two strict packets; at most 66 lower beats ahead of a waking one, seeds 1 to 3 | `make test UNIT=top TEST=strict_priority_port` |
| Port CIR and PIR, class CIR and PIR, egress throttled | within 1% | port CIR 0.9974 to 1.0050, port PIR 0.9980 to 1.0026, class CIR 0.9981 to 1.0019, class PIR 0.9994 to 1.0007 of the rate, seeds 1 to 3 | `make test UNIT=top TEST=shaper_rates` |
| Queue STRICT and QUANTUM at a commit | from the next cycle | strict precedence and DWRR shares judged from the commit, seeds 1 and 2 | `make test UNIT=top TEST=sched_mode_flip` |
| Queue ranges (QBASE, QCOUNT) moved at a commit with queues backlogged | shares within 2% in every window, strict precedence and ranges from the cycle after the commit | class shares 0.9982 to 1.0012, queue shares 0.9953 to 1.0056 of weight, 3,388 to 3,456 launches judged against the moved strict queue, no launch of the queues cut from a range, seeds 1 to 3 | `make test UNIT=top TEST=sched_range_commit` |
| Pause gating | no launch from 2 cycles after pause | 0 late launches | `make test UNIT=top TEST=pause_gating` |
| Spill plus refill bandwidth | at least 60% of the DRAM peak | 44.5 bytes per cycle, 100% of the peak | `make test UNIT=top TEST=spill_bandwidth` |
| Spill plus refill bandwidth, 64-byte packets | at least 60% of the DRAM peak | 33.9 bytes per cycle, 76.3% of the peak | `make test UNIT=top TEST=spill_bandwidth_64` |
| Spill rate of one queue, one-cell packets | 0.259 cells per cycle (100 Gb/s) | 0.326 | `make test UNIT=spill TEST=stream SEED=3 SIM_ARGS=+CELLS=1` |
| Spill rate of one queue, 65-byte packets | 0.512 cells per cycle (100 Gb/s) | 0.629 | `make test UNIT=spill TEST=stream SEED=5 SIM_ARGS="+CELLS=2 +LAST=1"` |
| Spill rate of one queue, 129-byte packets | 0.438 cells per cycle (100 Gb/s) | 0.491 | `make test UNIT=spill TEST=stream SEED=7 SIM_ARGS="+CELLS=3 +LAST=1"` |
| Spill rate, one-cell packets, queue manager ready low in 26% of cycles | 0.259 cells per cycle | 0.292 | `make test UNIT=spill TEST=stream SEED=6 SIM_ARGS="+CELLS=1 +SPREADY=74"` |
| T of one queue spilling 100 Gb/s of 64-byte packets | bounded (124 cells) | rose by 5 cells | `make test UNIT=top TEST=spill_100g_staging` |
| T of one queue spilling 100 Gb/s of 65 and 129-byte packets | bounded (124 cells) | rose by 16 and 15 cells | `make test UNIT=top TEST=spill_100g_staging SEED=2 SIM_ARGS=+LENGTH=65` (and `SEED=3 SIM_ARGS=+LENGTH=129`) |
| Spilled 25 Gb/s queue at 500 ns DRAM latency | no egress gap | 24.99 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_25g_no_gap` |
| Spilled 100 Gb/s queue at 500 ns DRAM latency | no egress gap | 99.99 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_100g_500ns` |
| Spilled 100 Gb/s queue of 64-byte packets at 500 ns | no egress gap | 99.99 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_100g_500ns SEED=2 SIM_ARGS=+LENGTH=64` |
| Long random test (unicast and multicast, lossless, spill, DRAM errors, commits) | judged by the model | passes at seeds 1 to 5, and at seed 1 from start states 2 and 3 | `make test UNIT=top TEST=random_mix` |
| Failing spill writes with refill reads of the queue in flight, three queues spilling, `REFILL_POOL_SIZE` 288 | abandon as the Errors section says, no hang, every other spilling queue still refilled | passes at seeds 1 to 7; at seed 1, 9 of 9 failing responses came with 2 to 7 refill reads of the queue in flight (3 with one waiting on AR), and 171 blocks and 439 copies were lost as the model counts | `make test UNIT=top TEST=bresp_refill_window` |
| No refill read of a queue after its failing spill write | none presented for the first time after the failing response | none; a waiting read is withdrawn four cycles after the response, seeds 1 and 2 | `make test UNIT=dram_arb TEST=bresp_hold` |
| Wait of an abandon after a failing spill write | one turn, and one more per abandon taken first | at most 2 turns and 267 cycles over 32 failing writes, seed 1 | `make test UNIT=spill TEST=bresp_error` |
| DRAM blocks and copies at the end of every top-level test with a DRAM region | `DRAM_FREE_BLOCKS` plus the blocks counted lost equals the data blocks; every admitted copy left, was counted lost or is held | holds in every such run of the regression, for example 54 + 9 = 63 blocks and 680 = 658 + 22 copies | `make test UNIT=top TEST=bresp_stale_block` |
| Line and branch coverage of `rtl/` | 90% | 99.2% of lines, 93.0% of branches, 86 of 86 cover points (4 ignored with reasons) | `make coverage` |
| Mutants, one-line faults drawn across every unit and module | each killed by its test, proved equivalent or waived (two at most) | 63 killed, 10 proved equivalent with eqy, 1 waived (row 4), 0 survived | `make mutants` |
| Protocol models | each within five minutes, no error | migration 1,224,289 states in 255 s, queue manager pipeline 1,987,298 states in 167 s, no error or deadlock, on the 8-core machine under a load average near 45 | `make model` |
| Queue order proof | a whole migration | bounded at 16 cycles after reset, which holds a spill, close and splice of one queue while another is served | `make formal` |
| Layout, unit by unit | every net routed, no DRC, no negative slack at WC and BC, routed netlist equal | `mcast_count`, `stats`, `ingress`, `dram_arb`, `admit` and `refill` pass every check (and `mcast` and `deq` in an earlier run); `qm` misses WC setup by 20.5 ps; `dram_blk` has 152 router DRC violations; `cellbuf` and `regs` fail in global route on congestion; `spill` and `sched` were not laid out | `make pnr` |
| Gate-level smoke test of the full-size synthesized netlist | passes | passes, 4,440 checks, on the netlist of an earlier state (not rerun on this one) | `make gate-smoke` |
| Control outputs of the synthesized netlist started from X | known from the first cycle after reset | known in every one of 4,000 cycles, on the netlist of an earlier state (not rerun on this one) | `make gate-xcheck` |
| Full-size synthesis, slow corner | 1.739 ns | met with 21 ps to spare by the layout estimate (latest path from the queue manager's dequeue event to a class deficit of the scheduler), 947,447 cells, 130,472 registers, 2,118,268 um2 | `make synth` |
| RAM macros at full size | | 517 fakeram7 256 x 256 and 2,069 fakeregfile 128 x 64 (4,687 register-file macros without packing) | `make synth` |

| Unit laid out | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Equivalence |
|---|---|---|---|---|---|---|
| `mcast_count` | 4,005 | 9,673 | +326.2 / +781.7 | +36.5 / +27.5 | 0 | equal |
| `stats` | 13,551 | 17,725 | +279.7 / +619.3 | +41.3 / +9.8 | 0 | equal |
| `ingress` | 22,118 | 7,348 | +170.3 / +570.2 | +22.6 / +12.4 | 0 | equal |
| `dram_arb` | 43,254 | 5,330 | +135.3 / +576.0 | +31.2 / +12.0 | 0 | equal |
| `admit` | 72,353 | 18,039 | +8.4 / +458.0 | +46.6 / +15.3 | 0 | equal |
| `refill` | 137,913 | 31,107 | +91.6 / +476.4 | +13.4 / +13.9 | 0 | equal |
| `qm` (4,096 descriptors) | 54,715 | 59,972 | -20.5 / +373.3 | +32.1 / +11.9 | 0 | equal |
| `mcast` (earlier run) | 3,547 | 497 | +515.8 / +810.3 | +19.6 / +17.6 | 0 | equal |
| `deq` (earlier run) | 26,136 | 3,381 | +322.9 / +684.5 | +22.7 / +7.4 | 0 | equal |

The synthesis figure is the tool's estimate with wires, clock tree and port buffers, on the merged
design before its last refill port fix. The gate-level runs use an earlier netlist and were not rerun. `make pnr` lays the
block out unit by unit from `syn/config.mk` and `syn/sht.sdc`, each unit at the parameters it has in
the top, except that the cell buffer (8 banks of 256 rows instead of 32 of 2,048, which would need 512
macros), the queue manager (4,096 descriptors instead of 65,536) and the DRAM block manager (caches of
256 entries instead of 1,024) are built smaller. Units with macros are placed in macro columns by
`syn/macro_columns.tcl`, with every macro in R0 and its pins off the M3 and M5 tracks, which is what
routes clean at the macros' pin edges. The layout figures are of the RTL before this round of spill,
refill and scheduler changes. The whole block, about 942,000 cells, is only
synthesized and timed (`make synth`). No release is stated: `make pnr` does not pass
(see the known issues).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis views of `sht_top` |
| `make test` | every unit and top-level test of `dv/unit/list.txt` and `dv/tests/list.txt`, `JOBS` at a time |
| `make test UNIT=top TEST=smoke SEED=1` | one top-level test (`UNIT=<unit>` for a unit test) |
| `make elab` | elaboration lint: no latch, combinational loop, undriven or multiply driven net |
| `make synth` | full-size synthesis and timing at the slow corner |
| `make pnr` | synthesis, layout, slack at both corners and equivalence of each unit in `PNR_UNITS`, then the check of their reports |
| `make gate-smoke` | the smoke test on the netlist of `make synth` |
| `make gate-xcheck` | the netlist of `make synth` started from X, with every control output checked from the first cycle after reset |
| `make mutants` | the mutant table (see `dv/mutants/README.rst`) |
| `make formal` | proofs of cell ownership and queue order at small sizes, then the same properties in simulation |
| `make coverage` | line and branch coverage of `rtl/` under Verilator over `dv/coverage/tests.txt`, `JOBS` at a time |
| `make model` | the Murphi models of the migration protocol and the queue manager pipeline (needs rumur) |

A full run of `.ci/run` (lint, elaboration, the regression, mutants, proofs and coverage, with lint,
elaboration and the proofs beside the regression) took 31 minutes on the 8-core build machine, from a
clean clone with an empty `HOME`. It prints the time of each step. The regression starts its longest runs
first, by `dv/tests/durations.txt`, which `scripts/regress.sh` writes after each run to
`build/sim/durations.txt`.

The commands of the simulator, synthesis, layout and equivalence tools are kept in `tools/`, whose
README gives their versions and which tool runs each step. The specification is `doc/interface.rst`,
the unit structure is in `doc/microarchitecture.rst`, and the register header is
`include/sht_regs.h`.

## Verification

Every unit has its own self-checking testbench under `dv/unit/`, with a model written in the testbench.
The top-level testbench in `dv/tb/` drives the ports only and checks against the transaction-level C
reference model in `dv/model/` (admission with the exact counter table and LFSR, per-queue order and
bytes across migration, DRAM and refill counters, scheduler shares and rates, statistics), which is
written from the specification. A DRAM slave model checks the AXI4 rules, returns reads out of order
across IDs and injects BRESP and RRESP errors, and it flags a refill read of an abandoned segment
presented after the failing response. At the end of every test with a DRAM region the testbench checks
that `DRAM_FREE_BLOCKS` and the blocks counted lost add up to the pool and that every admitted copy
left, was counted lost or is still held. Tests run from a random start state in two-state
simulation, and a few listed runs start in four-state simulation. The DRAM error tests also run from
two more start states (`+START=` in the lists). The random tests run at three seeds or
more, and every reset test checks that no port accepts a transfer in reset and that the block leaves
reset as specified, including resets of one cycle in traffic, in spill and in a commit. The test plan
is `doc/test_plan.rst`, and the design review table is `doc/design_review.rst`. The migration protocol
and the queue manager pipeline are model-checked in Murphi (`make model`, see `doc/models.rst`; the
Debian package is `rumur`). SymbiYosys proves cell ownership and reference counts, with the refill
landing path, on a 16-cell free list for every reachable state, and queue order, descriptor
conservation and backlog reporting on a queue manager of 4 queues and 16 descriptors for the first 16
cycles after reset, a bounded depth that holds a whole spill, close and splice of one queue while
another is served (`make formal`). Verilator measures line and branch coverage (`make coverage`).

## Known issues

| Item | Reason |
|---|---|
| Test `incast_then_steady` (top, seed 1) fails | at 24 Gb/s the four queues are still SPILLING with 490 to 660 cells each in DRAM 300,000 cycles after the incast; spill plus refill of the four queues needs about as much DRAM bandwidth as the block sustains and the backlog drains at only 1 Gb/s per queue, so the result depends on the seed and on small timing changes (it passes at 18 Gb/s) |
| Queue order proof is bounded | `make formal` proves queue order, descriptor conservation and backlog reporting for the first 16 cycles after reset, a depth that holds a whole spill, close and splice of one queue while another is served; k-induction does not close without invariants that tie the shadow lists to the link RAM. Descriptor reuse and a third launch of a queue are checked in simulation only, and the stop flag, lossless modes and partial room of a spill pop are not driven by the harness |
| Mutant 4 (ingress) waived | equivalent: the reset value it changes is never read, but its eqy proof no longer finishes within 20 minutes since the beat FIFO moved to RAM |
| Multicast blocks in the testbench | a DRAM block of whole multicast packets that fits two spilling queues of one group is left undecided until the bus shows its queue (a candidate's copy leaving before the block is read back, its copy in another block, the block read out of a candidate's segment order, an admitted copy between two of the block's packets, or a header chain while the naming block is unread). When a copy leaves after the block was read, or a counter check comes first, the queue is guessed, and those copies get a weaker check and are left out of the certain part of the watermark bounds (10 of 14 such blocks in `make test UNIT=top TEST=mcast_lossless_spilling SEED=2`, 3 of 6 with seed 1, 1 of 8 with seed 3). Blocks that continue a packet are still guessed at once. `random_mix` keeps one spilling member per group, and a group that names a spilling queue twice is not checked |
| Testbench rule for late first bursts | the top-level DRAM slave counts a block as part of an abandoned segment only if its first write burst was presented no later than the failing response, but the specification lets the spill engine present a first burst up to 2 cycles after it, and such a burst can wait in the arbiter; a block of that kind would be taken for the next segment and give a false testbench error. No run has shown it |
| `make pnr` fails | units are laid out one at a time. `mcast_count`, `stats`, `ingress`, `dram_arb`, `admit` and `refill` pass every check, and `mcast` and `deq` passed in an earlier run. `dram_blk` ends with 152 router DRC violations at the pins of macros turned MY, the best of two attempts; the all-R0 column placement found afterwards (now in `syn/`) has not been run on it. `cellbuf` does not route: in macro columns the 512-bit buses of its 256 x 256 macros overflow global route (40,371 tracks), and under the macro placer the last figures are 2,385 DRC violations and -185 ps, with the reset reaching `o_rfw_ready` through the combinational gating of the readies (-258 ps after clock tree). `regs` overflows global route by 31,922 tracks (setup -530 ps and hold -161 ps at global route on the `o_eclass_cfg` outputs). `qm` misses WC setup by 20.5 ps on the port-to-port path from `i_launch_valid` to `o_sp_req_ready`. `spill` and `sched` were not laid out; `sched` is 272,840 cells at full size and has no size parameter |
| Synthesis timing | the full-size layout estimate meets 1.739 ns by 21 ps (a run on the RTL before the latest spill, refill and scheduler changes missed by 75 ps), but the ideal-wire report before buffering is worst at -6,951 ps, at the write masks of the register block's multicast table macros driven from one clear flag, and no full layout of the block was run. The synthesized run did not include the last refill port fix |
