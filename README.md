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
  last copy to leave through a copies-left table that takes a packet's set and a copy's count-down in
  every cycle, copies on spilling queues sent to DRAM from the shared cells, and lossless copies
  kept on chip.
- Admission with one decision per cycle: descriptor reserve, per-queue minimum guarantees, four service
  pools, static and dynamic thresholds, PFC headroom with XOFF/XON hysteresis (headroom released
  first), WRED with ECN marking, the refill pool with its landing reserve, per-queue and per-class DRAM
  counts, and the whole counter transition table.
- Cell buffer of 65,536 cells in 32 single-port banks with per-bank free FIFOs, reference counts, a
  registered dequeue read and a late six-to-three bank select, plus a spill read, a refill write, a refill free and commit links.
- Queue manager with 65,536 descriptors, the H and T lists of every queue, conditional spill pops
  checked against the engine's room and the active lossless modes, close, splice and abandon, refill
  appends, and same-queue bypass on both sides.
- Migration to DRAM: a popped packet stays charged to its queue and pool until the spill engine
  reads its cells, one read release per block, so a packet split across blocks stays inside the
  buffer budget. The spill engine keeps several popped packets of a turn in flight, continues a
  turn into the next block of its queue on a further grant, and writes 2 KB
  blocks as four 512-byte bursts with up to 32 writes in flight, refill keeps 64 reads in flight for any number of spilling queues (a header's tag is freed at its own
  commit),
  reorders them in the cell buffer and commits in order, the block manager keeps its free list in DRAM
  behind two 1,024-entry caches, and the arbiter shares DRAM among queues by weight. Re-spill while
  refill is in flight, closing on a lossless class at the pop, COMMIT_DONE waiting on DRAM cells of
  classes made lossless, BRESP and RRESP errors with segment abandon (the queue's refill reads
  withdrawn four cycles after a failing write response, no first burst of the segment presented
  after the fourth spill burst that follows it, each segment abandoned once, and a queue that spills
  again while its abandon waits behind others keeps every block of its new segment), and an empty
  DRAM pool all work. `DRAM_FREE_BLOCKS` gives the blocks the manager can hand out.
- Three-level scheduler: strict priority and deficit round robin over queues, classes and ports, PFC
  pause gating of lossless classes within two cycles, CIR and PIR token buckets for 48 classes and 6
  ports, and exact credit check with the head packet's beats. Per-queue STRICT and QUANTUM and the
  class queue ranges take effect in the cycle after a commit.
- Egress window: a port may launch while fewer than 16 launched beats wait for the egress stream, and
  the older of the two packets in progress takes every beat it has ready, so port shares, port shapers
  and strict ports hold when TREADY throttles the stream. A strict port that wakes waits behind at
  most 95 beats of lower ports.
- Registers: the full map with shadow and active copies, commit with a background refresh of the
  per-queue tables, INIT_DONE, COMMIT_DONE, DRAM_LOST, interrupts, clear-on-read error counters and
  BUF_STALL_CNT, the cycles in which ingress waited for a buffer with fewer than two free cells.
  Reads of flop registers take two APB wait states, writes none.
- Per-queue statistics (packets, bytes, drops, marks, watermarks) with LO/HI capture and COUNTER_WRAP,
  and the pool WATERMARK cause.
- RAM wrappers that pack narrow arrays several entries to a register-file word through the write mask
  (2,215 register-file macros at full size in `make synth`).

## Measured results

Throughput is measured at the egress stream with one MAC model per port draining at its line rate
(ports 0 to 3 at 25 Gb/s, port 4 at 100 Gb/s) and counting 20 bytes of wire overhead per packet. The
DRAM model serves 44.5 bytes per cycle. The simulation figures are from the regression of this state
of the design in one run of `.ci/run`, seed 1 unless the command names another.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 64-byte packets | 200 Gb/s, no drops | 199.96 Gb/s, no drops | `make test UNIT=top TEST=line_rate_64` |
| Throughput, 65-byte packets | 200 Gb/s, no drops | 199.98 Gb/s, no drops | `make test UNIT=top TEST=line_rate_65` |
| Throughput, 66-byte packets | 200 Gb/s, no drops | 199.96 Gb/s, no drops | `make test UNIT=top TEST=line_rate_66` |
| Throughput, 129-byte packets | 200 Gb/s, no drops | 199.93 Gb/s, no drops | `make test UNIT=top TEST=line_rate_129` |
| Throughput, 1,500-byte packets | 200 Gb/s, no drops | 200.01 Gb/s, no drops | `make test UNIT=top TEST=line_rate_1500` |
| Throughput, 9,216-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_9216` |
| Throughput, size mix | 200 Gb/s, no drops | 199.56 Gb/s, no drops | `make test UNIT=top TEST=line_rate_mix` |
| Throughput, 129 and 257-byte packets, every port backlogged after a 2,000-cycle egress stall, port quanta 2,048 and 8,192 | 200 Gb/s, no drops | 200.01 Gb/s at 129 bytes, 199.99 at 257 bytes | `make test UNIT=top TEST=line_rate_stall_129` (and `line_rate_stall_257`) |
| Throughput, 64, 65 and 66-byte packets, three queues spilling on port 5 | 200 Gb/s, no drops | passes, no drops, 4,650, 9,176 and 9,114 cells written to DRAM in the window | `make test UNIT=top TEST=line_rate_64_spill` (and `_65_spill`, `_66_spill`) |
| Lossless 5-to-1 incast | no lossless drop | 0 drops, 24 XOFF edges timed against the model | `make test UNIT=top TEST=incast_lossless` |
| Headroom for 65-byte packets at 100 Gb/s | no lossless drop | 592 cells needed and held | `make test UNIT=admit TEST=headroom_65b` |
| Lossless 5-to-1 incast with multicast and spill running | no lossless drop, XOFF within 8 cycles | 0 drops in 1,204 lossless copies, 25 XOFF and 26 XON crossings, XOFF at most 0 cycles after the counter update | `make test UNIT=top TEST=incast_lossless_mcast_spill` |
| Queue below its guarantee | never drops | no drop | `make test UNIT=top TEST=guarantee_under_aggressor` |
| Queue below its guarantee, multicast and spill running | never drops | no drop | `make test UNIT=top TEST=guarantee_under_aggressor_mcast_spill` |
| Dynamic-threshold settling | within 1% of the pool | every point settles within its tolerance | `make test UNIT=top TEST=dt_settle` |
| Multicast packet rate, 64 bytes | the specification's budget, one packet per c decision cycles | 82.13 Mpps with 7 copies (574.9 million copies per second; 1,714 packets in the 12,000-cycle window, the most that one per 7 cycles allows), 143.75 with 4, 287.50 with 2, 575.00 with 1 | `make test UNIT=top TEST=mcast_rate` |
| Multicast egress, 64-byte copies | 200 Gb/s | 200.00 Gb/s with groups of one, 199.48 with groups of two, 199.77 with groups of seven | `make test UNIT=top TEST=mcast_rate` |
| Multicast packet rate, 64 bytes, copies launched while packets arrive, every queue in a class range | one packet per c cycles | 1.997, 2.995 and 6.985 cycles per packet for 2, 3 and 7 copies | `make test UNIT=top TEST=mcast_rate_launch` |
| DWRR queue shares | within 2% in every 200,000-cycle window | 0.9913 to 1.0100 of weight | `make test UNIT=top TEST=dwrr_shares` |
| DWRR queue shares, 1,024 queues backlogged | within 2% in every window | 0.9871 to 1.0128 of weight, seeds 1 and 2 | `make test UNIT=top TEST=sched_1024_queues` |
| DWRR port shares, egress throttled, 1:2:4:8 and 3:1 | within 2% in every window | 0.9977 to 1.0060 of weight over both weight sets, seeds 1 to 3 | `make test UNIT=top TEST=dwrr_shares_port` |
| Strict port, egress throttled | served first; a waking strict port behind at most 95 lower beats | no lower packet between two strict packets; at most 71 lower beats ahead of a waking one, seeds 1 to 3 | `make test UNIT=top TEST=strict_priority_port` |
| Port CIR and PIR, class CIR and PIR, egress throttled | within 1% | port CIR 0.9974 to 1.0043, port PIR 0.9984 to 1.0029, class CIR 0.9988 to 1.0018, class PIR 0.9994 to 1.0006 of the rate, seeds 1 to 3 | `make test UNIT=top TEST=shaper_rates` |
| Queue STRICT and QUANTUM at a commit | from the next cycle | strict precedence and DWRR shares judged from the commit, seeds 1 and 2 | `make test UNIT=top TEST=sched_mode_flip` |
| Queue ranges (QBASE, QCOUNT) moved at a commit with queues backlogged | shares within 2% in every window, strict precedence and ranges from the cycle after the commit | class shares 0.9986 to 1.0012, queue shares 0.9943 to 1.0057 of weight, 3,391 to 3,494 launches judged against the moved strict queue, no launch of the queues cut from a range, seeds 1 to 3 | `make test UNIT=top TEST=sched_range_commit` |
| Commits every 2,000 cycles that redraw every queue range, STRICT and QUANTUM, 200 backlogged queues | one deficit per queue, launches as the model allows | passes, no assertion fails, seeds 1 to 3 | `make test UNIT=top TEST=sched_range_churn` |
| Pause gating | no launch from 2 cycles after pause | 0 late launches | `make test UNIT=top TEST=pause_gating` |
| Spill plus refill bandwidth | at least 60% of the DRAM peak | 44.5 bytes per cycle, 100.0% of the peak | `make test UNIT=top TEST=spill_bandwidth` |
| Spill plus refill bandwidth, 64-byte packets | at least 60% of the DRAM peak | 34.3 bytes per cycle, 77.0% of the peak | `make test UNIT=top TEST=spill_bandwidth_64` |
| Spill rate of one queue, one-cell packets | 0.259 cells per cycle (100 Gb/s) | 0.322 | `make test UNIT=spill TEST=stream SEED=3 SIM_ARGS=+CELLS=1` |
| Spill rate of one queue, 65-byte packets | 0.512 cells per cycle (100 Gb/s) | 0.610 | `make test UNIT=spill TEST=stream SEED=5 SIM_ARGS="+CELLS=2 +LAST=1"` |
| Spill rate of one queue, 129-byte packets | 0.438 cells per cycle (100 Gb/s) | 0.563 | `make test UNIT=spill TEST=stream SEED=7 SIM_ARGS="+CELLS=3 +LAST=1"` |
| Spill rate, one-cell packets, queue manager ready low in 26% of cycles | 0.259 cells per cycle | 0.288 | `make test UNIT=spill TEST=stream SEED=6 SIM_ARGS="+CELLS=1 +SPREADY=74"` |
| T of one queue spilling 100 Gb/s of 64-byte packets | bounded (124 cells) | rose by 26 cells | `make test UNIT=top TEST=spill_100g_staging` |
| T of one queue spilling 100 Gb/s of 65 and 129-byte packets | bounded (124 cells) | rose by 36 and 33 cells | `make test UNIT=top TEST=spill_100g_staging SEED=2 SIM_ARGS=+LENGTH=65` (and `SEED=3 SIM_ARGS=+LENGTH=129`) |
| Spilled 25 Gb/s queue at 500 ns DRAM latency | no egress gap | 24.99 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_25g_no_gap` |
| Spilled 100 Gb/s queue at 500 ns DRAM latency | no egress gap | 100.00 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_100g_500ns` |
| Spilled 100 Gb/s queue of 64-byte packets at 500 ns | no egress gap | 100.00 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_100g_500ns SEED=2 SIM_ARGS=+LENGTH=64` |
| Long random test (unicast and multicast, lossless, spill, DRAM errors, commits) | judged by the model | passes at seeds 1 to 5, and at seed 1 from start states 2 and 3 | `make test UNIT=top TEST=random_mix` |
| Failing spill writes with refill reads of the queue in flight, three queues spilling, `REFILL_POOL_SIZE` 288 | abandon as the Errors section says, no hang, every other spilling queue still refilled | passes at seeds 1 to 3; at seed 1, 9 of 9 failing responses came with refill reads of the queue in flight or waiting (3 to 9 in flight, 4 with one waiting on AR), 155 blocks were counted lost (at least 139 expected) and 406 copies were lost as the model counts | `make test UNIT=top TEST=bresp_refill_window` |
| DRAM block whose first write burst reaches the port after its queue's failing response | placed as the Errors section allows: a block of the abandoned segment is never read and is counted lost, a block of the next segment is read back | passes at seeds 1 to 3; 13, 12 and 13 late blocks, 12 of the next segment at each seed and 1 of the abandoned segment (at place 1) at seeds 1 and 3, and none undecided | `make test UNIT=top TEST=bresp_late_block` |
| Incast, then four 25 Gb/s queues at 24 Gb/s (18 Gb/s at seed 2) | every queue `NORMAL`, DRAM quiet and no drop 300,000 cycles after the incast | passes at seeds 1, 2 and 4, and at seed 1 with the DRAM model at 225 Gb/s | `make test UNIT=top TEST=incast_then_steady SEED=1` |
| No refill read of a queue after its failing spill write | none presented for the first time after the failing response | none; a waiting read is withdrawn four cycles after the response, seeds 1 and 2 | `make test UNIT=dram_arb TEST=bresp_hold` |
| Late first burst and refill-read hold after a failing spill write, reached exactly | place 4 at most, no refill read first presented in the four cycles after the response | latest place 4 over 8 late first bursts, earliest refill read at F + 5 over 16 hold rounds, seed 1 | `make test UNIT=top TEST=bresp_bound_exact` |
| A queue that spills again while its abandon waits behind the abandons of two other queues | every queue `NORMAL` with 0 in `QSTAT_DRAM` within 150,000 cycles of the end of the traffic, and every block of a segment not abandoned read back | passes at seeds 1 to 3, with `+B_FIRST` at seeds 2 and 3, and with one candidate and one blocker queue; 24 to 26 segments abandoned in 8 events (12 in 6 events with one pair), every queue drained 22,400 to 59,840 cycles after the traffic ended | `make test UNIT=top TEST=spill_restart_abandon` |
| A header read that fails again after its segment is abandoned | nothing more abandoned, the queue's next segment read back, the read counted once in `RRESP_ERR_CNT` | passes at seeds 1 to 3, two abandons in each of 6 rounds, the held read returned 110 to 499 cycles after `DRAM_LOST` was first set, each round drained within 26,408 cycles | `make test UNIT=top TEST=header_reread_abandoned` |
| Random segment abandons on eight spilling queues (failing writes, headers failing once and twice, reads once more after the abandon, failing data beats) | each segment abandoned once, every queue drained after each pause, `BRESP_ERR_CNT` and `RRESP_ERR_CNT` exact, every written block of a live segment read back | passes at seeds 1 to 8, with 52 to 65 segments abandoned and 19 to 32 failing read bursts per seed, 6 to 12 of them after their segment's abandon | `make test UNIT=top TEST=abandon_churn` |
| Refill with more spilling queues than read tags (120 queues, `REFILL_TARGET` 2) | every spilled packet refilled and sent | passes at seeds 1 to 3 and with 90 queues at a target of 7 | `make test UNIT=top TEST=refill_many_queues` |
| Outputs in every reset cycle, from random and unknown start states | low | passes, six runs | `make test UNIT=top TEST=reset_outputs` |
| Decisions in the cycles around a COMMIT | old configuration up to the commit's cycle, new from the next | passes for every field, seeds 1 to 3 | `make test UNIT=top TEST=commit_decision_cycle` |
| Refill issue decision across a COMMIT (target and pool size changed together) | no burst that neither configuration allows | passes at seeds 1 to 3, no refill read over 30 commit pairs | `make test UNIT=top TEST=refill_commit_mix` |
| Shaper enable switched by a COMMIT next to a launch, port and class shapers | the launch charged as it was selected | passes at seeds 1 to 3 at both levels, with a launch in t + 1 in 6 of 12 commits of each kind | `make test UNIT=top TEST=shaper_enable_commit` (and `SIM_ARGS=+LEVEL=class`) |
| Wait of an abandon after a failing spill write | one turn, and one more per abandon taken first | at most 2 turns and 409 cycles over 21 failing writes, seed 1 (the abandon reads and releases a part-read packet before it is reported) | `make test UNIT=spill TEST=bresp_error` |
| Spill write responses failing after their turn, other queues granted meanwhile (48 failures) | only the failing queue's segment abandoned, every other queue's packets sent | passes at seeds 1 and 2; seed 3 is a known failure (see the known issues) | `make test UNIT=top TEST=bresp_after_turn` |
| DRAM blocks and copies at the end of every top-level test with a DRAM region | `DRAM_FREE_BLOCKS` plus the blocks counted lost equals the data blocks; every admitted copy left, was counted lost or is held | holds in every such run of the regression, for example 55 + 8 = 63 blocks and 680 = 660 + 20 copies | `make test UNIT=top TEST=bresp_stale_block` |
| Line and branch coverage of `rtl/` | 90% | 99.13% of lines, 93.21% of branches, 86 of 86 cover points (4 ignored with reasons) | `make coverage` |
| Mutants, one-line faults drawn across every unit and module | each killed by its test, proved equivalent or waived (two at most) | 66 killed, 9 proved equivalent with eqy, 2 waived (rows 4 and 96), 0 survived | `make mutants` |
| Protocol models | each within five minutes, no error | migration 1,224,289 states in 255 s, queue manager pipeline 1,987,298 states in 167 s, no error or deadlock, on the 8-core machine under a load average near 45 | `make model` |
| Queue order proof | a whole migration | bounded at 16 cycles after reset, which holds a spill, close and splice of one queue while another is served | `make formal` |
| Layout, unit by unit | every net routed, no DRC, no negative slack at WC and BC, routed netlist equal | `mcast`, `mcast_count`, `deq`, `cellbuf` (8 banks of 512 rows), `stats`, `ingress`, `dram_arb`, `refill`, `dram_blk` (caches of 256), `admit`, `spill` and `regs` pass every check; `sched` at its full 1,024 queues routes with no DRC violation and is proved equal but misses WC setup by 124.1 ps, and `qm` at its full 65,536 descriptors stops in global routing (see the table below and the known issues) | `make pnr` |
| Gate-level smoke test of the full-size synthesized netlist | passes | passes, 4,448 checks at cycle 68,981 | `make gate-smoke` |
| Control outputs of the synthesized netlist started from X | known from the first cycle after reset | known in every one of 4,000 cycles after reset | `make gate-xcheck` |
| Full-size synthesis, slow corner | 1.739 ns | missed by 67 ps by the layout estimate, so `make synth` fails; 970,042 cells, 141,990 registers, 2,141,942 um2; the latest path runs in the scheduler from a class hold valid flag to the output queue number (-66.5 ps, `u_sched.u_class.hold_valid_r[5]` to `u_sched.out_qid_r[4]`), and the next path of another kind is `i_in_tuser` to the ingress beat RAM's write data (+21.1 ps) | `make synth` |
| RAM macros at full size | | 517 fakeram7 256 x 256 and 2,215 fakeregfile 128 x 64 (2,247 with the unit borders kept) | `make synth` |

| Unit laid out | Cells | Area (um2) | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Equivalence |
|---|---|---|---|---|---|---|
| `mcast` (four queue number copies, as in the top) | 7,626 | 1,039 | +292.9 / +476.5 | +59.7 / +21.2 | 0 | equal |
| `mcast_count` | 8,667 | 17,006 | +128.8 / +414.7 | +75.1 / +17.2 | 0 | equal |
| `deq` | 29,429 | 3,978 | +193.5 / +424.3 | +33.3 / +6.7 | 0 | equal |
| `cellbuf` (8 banks of 512 rows) | 104,786 | 113,242 | +20.1 / +510.6 | +49.7 / +12.0 | 0 | equal |
| `stats` | 13,551 | 17,725 | +257.6 / +714.7 | +41.3 / +9.8 | 0 | equal |
| `ingress` | 22,118 | 7,348 | +78.2 / +365.1 | +63.5 / +12.4 | 0 | equal |
| `dram_arb` | 41,965 | 5,235 | +60.2 / +445.3 | +42.2 / +11.1 | 0 | equal |
| `refill` | 126,397 | 43,637 | +54.8 / +426.0 | +56.4 / +14.3 | 0 | equal |
| `dram_blk` (caches of 256) | 10,898 | 4,133 | +209.6 / +477.2 | +68.1 / +11.6 | 0 | equal |
| `admit` | 70,656 | 17,947 | +86.2 / +426.8 | +45.0 / +12.2 | 0 | equal |
| `sched` (1,024 queues) | 453,293 | 55,145 | -124.1 / +504.9 | +48.7 / +13.7 | 0 | equal |
| `spill` | 188,722 | 35,788 | +46.8 / +394.9 | +45.7 / +15.3 | 0 | equal |
| `regs` | 235,971 | 87,978 | +28.4 / +371.8 | +60.5 / +16.0 | 0 | equal |
| `qm` (65,536 descriptors) | | | stops in global routing | | | not run |

The synthesis figure is the tool's estimate with wires, clock tree and port buffers, on this state.
`make pnr` lays the block out unit by unit from `syn/config.mk` and `syn/sht.sdc`, each unit at the
parameters it has in the top, except that the cell buffer (8 banks of 512 rows instead of 32 of 2,048,
the smallest size at which its count and free-list RAMs stay macros as at full size) and the DRAM block
manager (caches of 256 entries instead of 1,024) are built smaller, as the statement of work allows. The
scheduler and the queue manager are laid out at full size. Units with macros are placed in macro
columns, and the cell buffer in macro rows, by `syn/macro_columns.tcl`, with every macro in R0 and its
pins off the M3 and M5 tracks. The corner report reads the worst path of every path group, paths between
ports among them, and gives the ports' virtual clock the span of each corner's own clock tree (see the
microarchitecture document, Constraints), and refill's hold repair leaves output hold to that report.
The register block's hold repair gets a second pass with a larger buffer budget after the clock tree and
after global routing (`syn/hold_repair.tcl`, `syn/hold_repair_grt.tcl`). The `spill` and `regs` rows
were laid out on the sources and settings of this state, and `sched` and `qm` were laid out again on
sources whose units are unchanged in this state, with the same `sched` figures as before. Only the
spill engine's RTL changed in this state, so the other units were not laid out again after that change.
The `refill`, `dram_arb`, `mcast`, `mcast_count` and `admit` rows were laid out on sources whose units
are unchanged in this state. The other rows are of layouts made on earlier states whose units are
unchanged since, and their routed netlists were read again against those sources by
`make pnr-recheck`. The `qm` row has no figures: its runs at full size stopped in global routing (see
the known issues). The gate-level rows above were run on the netlist of the synthesis row.
The whole block, about 970,000 cells, is only synthesized and timed (`make synth`). No release is
stated: `make pnr` does not pass (see the known issues).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis views of `sht_top` |
| `make test` | every unit and top-level test of `dv/unit/list.txt` and `dv/tests/list.txt`, `JOBS` at a time |
| `make test UNIT=top TEST=smoke SEED=1` | one top-level test (`UNIT=<unit>` for a unit test) |
| `make elab` | elaboration lint: no latch, combinational loop, undriven or multiply driven net |
| `make synth` | full-size synthesis and timing at the slow corner |
| `make pnr` | synthesis, layout, slack at both corners and equivalence of each unit in `PNR_UNITS`, then the check of their reports |
| `make pnr-recheck` | the corner report (with the constraints of that run), the equivalence with the present sources and the check, again, of the layouts of an earlier `make pnr` in `build/pnr` |
| `make gate-smoke` | the smoke test on the netlist of `make synth` |
| `make gate-xcheck` | the netlist of `make synth` started from X, with every control output checked from the first cycle after reset |
| `make mutants` | the mutant table (see `dv/mutants/README.rst`) |
| `make formal` | proofs of cell ownership and queue order at small sizes, then the same properties in simulation |
| `make coverage` | line and branch coverage of `rtl/` under Verilator over `dv/coverage/tests.txt`, `JOBS` at a time |
| `make model` | the Murphi models of the migration protocol and the queue manager pipeline (needs rumur) |

A full run of `.ci/run` (lint, elaboration, the regression, mutants, proofs and coverage, with lint,
elaboration and the proofs beside the regression) from a clean clone with an empty `HOME` took 32
minutes on the 8-core build machine on an earlier state. On this state's RTL, with layouts and a synthesis
running beside it, it took 81 minutes: lint 176 s, elaboration 7 s, the regression 3,428 s with the
proofs (1,604 s) beside it, mutants 354 s (66 killed, 9 proved, 2 waived, 0 survived), "540 passed,
0 failed" with 8 known failures reported; its coverage step failed, because Verilator refused a
declaration after a statement in the spill bench, which was then moved and the spill coverage runs
passed. It prints the time of each step. The regression starts its longest runs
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
left, was counted lost or is still held. At the end of every top-level test whose configuration meets
the buffer budget, `BUF_STALL_CNT` must read 0, and the APB driver checks the wait states of every
access against the specification's table. A run passes only with its pass line and no error line in its
log, so a design assertion that fires fails it. Tests run from a random start state in two-state
simulation, and a few listed runs start in four-state simulation. Four DRAM error tests
(`spill_abandon_mcast`, `bresp_stale_block`, `header_read_error` and `random_mix`) also run from two
more start states (`+START=` in the lists). The random tests run at three seeds or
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
| `make pnr` fails | units are laid out one at a time, and twelve pass every check. `sched` at its full 1,024 queues routes with no DRC violation, is proved equal and meets hold, but misses WC setup by 124.1 ps on the cap limits that the class shapers form from their configuration inputs (`u_class.g_class_shaper[3].u_shaper.limit_high_carry_r`, from `i_eclass_cfg`), which the constraints give 30% of the period outside the block. Its 100 worst WC endpoints also hold register-to-register paths missing by 80 to 103 ps (class deficits to the hold fit and look-ahead bytes, queue idle flags to the weighted first-set search, the launch queue number), so registering the configuration alone would not close it; no scheduler change was made in this state, and its layout, run again on unchanged sources, gave the same figures. `qm` at its full 65,536 descriptors (1,207 register-file macros in 44 columns of a 999 um core) stops in global routing with congestion (GRT-0116) on M6, the only horizontal layer over the macro columns, after about 41 minutes; after the clock tree its WC setup was -1,253 ps with 2,283 failing ends, on the read gathers of the deep RAMs, on state stages whose tables stand up to 975 um apart and on ports placed far apart. A floorplan with the columns ordered by RAM group, the ports in a band under the tables and a placement density of 0.35 also stopped in global routing and was not kept. Registered row selects in the RAM wrapper, a next-pointer write one cycle later and a free list decoupled from the enqueue valid were planned and reviewed, but they are not in this state and were not laid out. Two or more attempts were made at each. No release is stated |
| Synthesis timing, `make synth` fails | the full-size layout estimate misses 1.739 ns by 67 ps on the scheduler's path from a class hold valid flag to the output queue number, and `make synth` fails whenever the estimate misses the clock. With the unit borders kept (`SYNTH_UNIT_BORDERS=1`) it missed by 72 ps on an earlier state of the same scheduler, which was not run again. Estimates of one state differ by some tens of ps between runs (from 1 ps to 67 ps with this scheduler), and the scheduler's layout misses by more (see `make pnr` above) |
| Tests `budget_egress_hold` (top, seeds 1 to 3) fail | with the buffer budget met exactly and the egress stream held, `o_in_tready` is low every other cycle in the middle of admitted 9,216-byte packets while about 4,000 cells are free (2,957, 2,862 and 2,202 such cycles). The cell buffer's bank pick takes the lowest eligible banks, so the buffer fills from bank 0 and the free rows gather in the top three banks, and with three or fewer usable banks the ingress write is ready only in alternate cycles, refill turn or not. The design before the registered readies refused fewer cycles (634 against 3,740 at seed 1) but fails the same test when fewer than two banks are usable. No data is lost and every run ends. `BUF_STALL_CNT` reads 0, since the buffer never has fewer than two free cells. Taking turns only while a refill cell waits removes the alternate refusals, and a pick that starts at a rotating bank removed every refusal in a trial copy, at a cost on the pick path that was not synthesized |
| `IRQ_STATUS.DRAM_LOST` set twice per abandon | the spill engine's abandon report sets the cause when it counts the segment's lost blocks, and the abandon sets it again 300 to 600 cycles later with `STATUS.DRAM_LOST`, where the Errors section sets both bits once, together. Software that clears the cause after the first setting sees a second interrupt for the same abandon. Found by `header_reread_abandoned`, which therefore allows two settings per abandon; not fixed |
| Test `abandon_burst` (top, seeds 1 to 3) fails: more than four abandons at once hang their queues | refill queues the spill engine's abandon reports in four entries, and the spill engine reports with no back-pressure. When the write responses of eight spilling queues, each with refill reads in flight and landed cells, fail within 8 cycles, the fifth and later reports find the queue full and are lost (assertion `sht_refill: abandon lost`, 3, 4 and 4 times at seeds 1 to 3). Each such queue reads `NORMAL` with `QSTAT_DRAM` never cleared, its refill cells are never freed, its lost packets are not counted in `STATS_DROPS`, and by reading the RTL the spill engine takes no turn of it again. Four at once pass (`+FAILING=4`), five lose one. Mending it needs the spill engine to take an abandon only while refill has room, which changes the spill engine and its layout; not fixed. The six segment start slots of refill are enough only while at most four abandons are queued |
| Queue `NORMAL` before its DRAM count is cleared after an abandon | the Errors section lists clearing DQ_q ahead of the splice that makes the queue `NORMAL`, without saying whether the steps are ordered in time. The design splices first, and `QSTAT_DRAM` reads 0 150 to 400 cycles after `QSTAT_STATE` reads `NORMAL` (seen in `abandon_burst`). No test judges the order |
| Refill work after a commit raises `REFILL_TARGET` | a queue whose refill work bit was cleared under the old target is asked for again by the DRAM arbiter only after the refill unit's scan reaches it, up to 1,024 cycles after the commit. Found by reading the RTL; the specification gives no bound, and no test measures it |
| Scheduler selection after a commit | a packet of a port allowed 1 to 3 cycles after a commit's first active cycle starts about 50 cycles later (seen in `shaper_enable_commit`), because queue visits wait for every launch in flight to get its dequeue event; the specification gives no bound |
| DRAM arbiter weight test | `weight_commit` drives the arbiter's table data as the register block's bank flip does, without the register block; a second queue whose DRAM work comes and goes at every visit of the first is not tested |
| Mutant 96 (scheduler) waived | the fault cuts a dequeue event's queue number to 9 bits before the range compare of the queue level. It survives the scheduler's `random`, `queues_1024`, `queues_1024_spread` and `range_commit` tests at seed 1, no test that shows it was found, and it is not proved equivalent |
| Scheduler commit paths not shown to be needed by a test | in trials on copies of the scheduler, removing the forwarding of a deficit write that lands in the cycle of its read, the visit hold after a commit or the current-slot gate of the catch still passed `range_commit`, and a slot that keeps its quantum across a commit failed it at one seed of three. The hold's length is reported by the unit test, not asserted, because it depends on the queue manager's event latency |
| Early TLAST corrections of multicast copies | they wait on admission's release port for corrections, which is not ready in a cycle with a launch release, so multicast packets that end early can still hold replication at a full launch rate. Found by reading the RTL; no test offers that traffic |
| Late DRAM block bound not shown to fail | `bresp_bound_exact` reaches place 4 and catches a refill-read hold one cycle shorter, but a deliberate test bug that marks the blocks of a failing write's queue one cycle late is not caught, because place 5 needs the spill engine to issue a first burst in every cycle from F - 1 to F + 3 on an idle address path, which no test produces |
| Test `refill_many_queues` (top, seed 4, 66 queues) fails | three copies of queue 136, decided at cycles 13,607, 13,760 and 13,799, are dropped where the model admits them (6 model errors). The cause, in the design or the model, was not found. Seeds 1 to 3 with 120 queues and seed 1 with 90 queues pass |
| Test `bresp_after_turn` (top, seed 3) fails | `STATS_DROPS` of queue 0 rises from 16 to 257 by cycle 61429, 314 cycles after queue 1's write response failed, and the test allows that rise only to queue 1. Queue 0's own response had failed at cycle 58195 with no drop counted 300 cycles later, the lost-run check matches its lost packets to its own failures, and the model reports no error, so the drops may be its own abandon counted late. Whether the design or the test's window is at fault was not settled. Seeds 1 and 2 pass; before the spill engine stopped taking an abort from the queue of its last turn while idle, all of seeds 1 to 6 failed |
| Reference model and wrong abandons | the model takes every spilled packet of a queue that has had any abandon as lost, and judges a missing packet only when a later one of its queue leaves, so it alone does not catch a segment abandoned without a failure of its own; `bresp_after_turn` checks that with `STATS_DROPS` and the lost runs |
| Spill exit scan allowance | the spill unit test `exit_scan` allows 50 cycles from the clearing of a queue's exit condition to its close for a scan read made before the clear. Seed 2 on the spill engine with the registered spill read and seed 3 on the one before it were seen at 60 cycles; both pass on this state (`make test UNIT=spill TEST=exit_scan SEED=2`). The specification gives no bound, so the allowance is not one that the design is known to keep |
| Abandons while `IRQ_STATUS.DRAM_LOST` stays set | the release of an abandon's popped cells is bounded by the cycle in which the abandon sets `STATUS.DRAM_LOST` and `IRQ_STATUS.DRAM_LOST`; when software leaves the interrupt set across abandons, a later abandon shows no edge at the ports, and a model cannot tell when its release became visible |
| Shaper debt floor in the model | the specification stops charging a bucket more than 2^24 bytes in debt; the reference model does not, and no test reaches the floor |
| Queue order proof is bounded | `make formal` proves queue order, descriptor conservation and backlog reporting for the first 16 cycles after reset, a depth that holds a whole spill, close and splice of one queue while another is served; k-induction does not close without invariants that tie the shadow lists to the link RAM. Descriptor reuse and a third launch of a queue are checked in simulation only, and the stop flag, lossless modes and partial room of a spill pop are not driven by the harness |
| Mutant 4 (ingress) waived | equivalent: the reset value it changes is never read, but its eqy proof no longer finishes within 20 minutes since the beat FIFO moved to RAM |
| Multicast blocks in the testbench | a DRAM block of whole multicast packets that fits two spilling queues of one group is left undecided until the bus shows its queue (a candidate's copy leaving before the block is read back, its copy in another block, the block read out of a candidate's segment order, an admitted copy between two of the block's packets, or a header chain while the naming block is unread). When a copy leaves after the block was read, or a counter check comes first, the queue is guessed, and those copies get a weaker check and are left out of the certain part of the watermark bounds (10 of 14 such blocks in `make test UNIT=top TEST=mcast_lossless_spilling SEED=2`, 3 of 6 with seed 1, 1 of 8 with seed 3). Blocks that continue a packet are still guessed at once. `random_mix` keeps one spilling member per group, and a group that names a spilling queue twice is not checked |
| Late DRAM blocks in the testbench | a block whose first write burst reaches the port after its queue's failing response is placed by its contents, and its place among the spill bursts first presented after the response is checked against the specification's bound of 4. A late block within the bound that fits both segments stays undecided, as the specification allows either there. A late block past the bound that its contents leave undecided is taken as the next segment's and must be read back; when that segment is abandoned too before the block is read, the block is reported as unconfirmed. A late block past the bound whose queue is only a guess (a multicast block that fits two queues) fails the run as undecidable. No time bound in cycles is checked. `bresp_late_block` produces late blocks of the next segment only |
