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
- Multicast replication to up to seven queues per group (256 groups): one admission decision per copy,
  cells stored once with a reference count, the ingress class charged once per packet and released by
  the last copy to leave, copies on spilling queues sent to DRAM from the shared cells, and lossless
  copies kept on chip.
- Admission with one decision per cycle: descriptor reserve, per-queue minimum guarantees, four service
  pools, static and dynamic thresholds, PFC headroom with XOFF/XON hysteresis (headroom released
  first), WRED with ECN marking, the refill pool with its landing reserve, per-queue and per-class DRAM
  counts, and the whole counter transition table.
- Cell buffer of 65,536 cells in 32 single-port banks with per-bank free FIFOs, reference counts and a
  late five-to-three bank select, plus a spill read, a refill write, a refill free and commit links.
- Queue manager with 65,536 descriptors, the H and T lists of every queue, spill peek and pop, close,
  splice and abandon, refill appends, and same-queue bypass on both sides.
- Migration to DRAM: the spill engine writes 2 KB blocks as four 512-byte bursts with up to 32 writes in
  flight, refill keeps 64 reads in flight, reorders them in the cell buffer and commits in order, the
  block manager keeps its free list in DRAM behind two 1,024-entry caches, and the arbiter shares DRAM
  among queues by weight. Re-spill while refill is in flight, closing on a lossless class at the pop,
  COMMIT_DONE waiting on DRAM cells of classes made lossless, BRESP and RRESP errors with segment
  abandon, and an empty DRAM pool all work.
- Three-level scheduler: strict priority and deficit round robin over queues, classes and ports, PFC
  pause gating of lossless classes within two cycles, CIR and PIR token buckets for 48 classes and 6
  ports, exact credit check with the head packet's beats, and one launch per cycle from a register.
- Dequeue with two walking packets, interleaved beats of different ports, and TREADY back-pressure.
- Registers: the full map with shadow and active copies, commit with a background refresh of the
  per-queue tables, INIT_DONE, COMMIT_DONE, DRAM_LOST, interrupts and clear-on-read error counters.
- Per-queue statistics (packets, bytes, drops, marks, watermarks) with LO/HI capture and COUNTER_WRAP,
  and the pool WATERMARK cause.

## Measured results

Throughput is measured at the egress stream with one MAC model per port draining at its line rate
(ports 0 to 3 at 25 Gb/s, port 4 at 100 Gb/s) and counting 20 bytes of wire overhead per packet. The
DRAM model serves 44.5 bytes per cycle. The figures are from seed 1.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 64-byte packets | 200 Gb/s, no drops | 199.94 Gb/s, no drops | `make test UNIT=top TEST=line_rate_64` |
| Throughput, 65-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_65` |
| Throughput, 66-byte packets | 200 Gb/s, no drops | 199.96 Gb/s, no drops | `make test UNIT=top TEST=line_rate_66` |
| Throughput, 129-byte packets | 200 Gb/s, no drops | 200.01 Gb/s, no drops | `make test UNIT=top TEST=line_rate_129` |
| Throughput, 1,500-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_1500` |
| Throughput, 9,216-byte packets | 200 Gb/s, no drops | 199.98 Gb/s, no drops | `make test UNIT=top TEST=line_rate_9216` |
| Throughput, size mix | 200 Gb/s, no drops | 199.68 Gb/s, no drops | `make test UNIT=top TEST=line_rate_mix` |
| Throughput, 64-byte packets, three queues spilling on port 5 | 200 Gb/s, no drops | 200.00 Gb/s, no drops, 4,619 cells written to DRAM and 1,547 packets refilled in the window | `make test UNIT=top TEST=line_rate_64_spill` |
| Throughput, 65 and 66-byte packets, three queues spilling on port 5 | 200 Gb/s, no drops | 200.02 and 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_65_spill`, `line_rate_66_spill` |
| Lossless 5-to-1 incast | no lossless drop | 0 drops, 14 XOFF edges timed against the model | `make test UNIT=top TEST=incast_lossless` |
| Headroom for 65-byte packets at 100 Gb/s | no lossless drop | 592 cells needed and held | `make test UNIT=admit TEST=headroom_65b` |
| Lossless 5-to-1 incast with multicast and spill running | no lossless drop, XOFF within 8 cycles | 0 drops in 1,205 lossless copies, 24 XOFF crossings, XOFF at most 2 cycles after the counter update | `make test UNIT=top TEST=incast_lossless_mcast_spill` |
| Queue below its guarantee | never drops | no drop | `make test UNIT=top TEST=guarantee_under_aggressor` |
| Queue below its guarantee, multicast and spill running | never drops | 573 copies, no drop | `make test UNIT=top TEST=guarantee_under_aggressor_mcast_spill` |
| Dynamic-threshold settling | within 1% of the pool | 12 points (alpha -2, 0, 2, 3 with 1, 2 and 4 queues), worst queue 32 cells from its formula in a pool of 8,192 (0.39%) | `make test UNIT=top TEST=dt_settle` |
| Multicast packet rate, 64 bytes | the specification's budget, one packet per c + 2 cycles | 63.87 Mpps with 7 copies (447 million copies per second), 143.75 Mpps with 2, 191.67 Mpps with 1 | `make test UNIT=top TEST=mcast_rate` |
| DWRR queue shares | within 2% in every 200,000-cycle window | 0.9955 to 1.0036 of weight, 532 windows | `make test UNIT=top TEST=dwrr_shares` |
| DWRR class shares | within 2% in every window | 0.9983 to 1.0023 of weight, 2,133 windows | `make test UNIT=top TEST=dwrr_shares_class` |
| Pause gating | no launch from 2 cycles after pause | 0 late launches in 16 pause edges | `make test UNIT=top TEST=pause_gating` |
| Class CIR, class PIR, port PIR | within 1% | 0.9991 to 1.0016, 0.9994 to 1.0007, 0.9983 to 1.0023 of the rate | `make test UNIT=top TEST=shaper_rates` |
| Spill plus refill bandwidth | at least 60% of the DRAM peak | 44.5 bytes per cycle, 100% of the peak | `make test UNIT=top TEST=spill_bandwidth` |
| Spilled 25 Gb/s queue at 500 ns DRAM latency | no egress gap | 24.99 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_25g_no_gap` |
| Spilled 100 Gb/s queue at 500 ns DRAM latency | no egress gap | 99.99 Gb/s, MAC empty 0 cycles | `make test UNIT=top TEST=spill_100g_500ns` |
| Line and branch coverage of `rtl/` | 90% | 99.1% of lines, 97.8% of branches, 86 of 86 cover points (4 ignored with reasons) | `make coverage` |
| Full-size synthesis, slow corner | 1.739 ns | missed by 85 ps by the layout estimate, 944,079 cells, 129,515 registers | `make synth` |

The synthesis figure is the tool's estimate with wires, clock tree and port buffers, for the design with
multicast and every unit in. Its latest path runs from the queue manager's dequeue stage into the
scheduler's port deficits. The best run of the day, on the design before multicast, missed by 1 ps, and
the estimate moved by up to 95 ps between runs whose changes touched only the spill engine. Its
ideal-wire report before any buffering is worst at -6.4 ns, on nets of high fan-out from replication into
admission's first stage, so the figure is not sign-off. No layout was run.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis views of `sht_top` |
| `make test` | every unit and top-level test of `dv/unit/list.txt` and `dv/tests/list.txt`, `JOBS` at a time |
| `make test UNIT=top TEST=smoke SEED=1` | one top-level test (`UNIT=<unit>` for a unit test) |
| `make elab` | elaboration lint: no latch, combinational loop, undriven or multiply driven net |
| `make synth` | full-size synthesis and timing at the slow corner |
| `make mutants` | the mutant table (see `dv/mutants/README.rst`) |
| `make formal` | proofs of cell ownership and queue order at small sizes, then the same properties in simulation |
| `make coverage` | line and branch coverage of `rtl/` under Verilator over `dv/coverage/tests.txt`, `JOBS` at a time |
| `make model` | the Murphi models of the migration protocol and the queue manager pipeline (needs rumur) |

The commands of the simulator, synthesis and equivalence tools are kept in `tools/`, whose README gives
their versions and which tool runs each step. The specification is `doc/interface.rst`, the unit
structure is in `doc/microarchitecture.rst`, and the register header is `include/sht_regs.h`.

## Verification

Every unit has its own self-checking testbench under `dv/unit/`, with a model written in the testbench.
The top-level testbench in `dv/tb/` drives the ports only and checks against the transaction-level C
reference model in `dv/model/` (admission with the exact counter table and LFSR, per-queue order and
bytes across migration, DRAM and refill counters, scheduler shares and rates, statistics), which is
written from the specification. A DRAM slave model checks the AXI4 rules, returns reads out of order
across IDs and injects BRESP and RRESP errors. Tests run from a random start state in two-state
simulation, and a few listed runs start in four-state simulation. The test plan is `doc/test_plan.rst`,
and the design review table is `doc/design_review.rst`. The migration protocol and the queue manager
pipeline are model-checked in Murphi (`make model`, see `doc/models.rst`; the Debian package is `rumur`).
SymbiYosys proves cell ownership and reference counts on a 16-cell free list and queue order on a
queue manager of 4 queues and 16 descriptors (`make formal`), and Verilator measures line and branch
coverage (`make coverage`).

## Known issues

| Item | Reason |
|---|---|
| Test `incast_then_steady` (top, seed 1) fails | at 24 Gb/s a queue is still SPILLING 300,000 cycles after the incast; spill plus refill of the four queues needs about as much DRAM bandwidth as the block sustains and the backlog drains at 1 Gb/s per queue, so the result depends on the seed (it passes at 18 Gb/s) |
| Test `spill stream 3 +CELLS=1` (spill unit) fails | one-cell packets spill at 0.117 cells per cycle against 0.259 for a 100GbE port, because every packet needs a peek and a pop of the queue manager |
| Tests `dwrr_shares_port` and `shaper_rates` (top, seed 1) fail | with the egress stream as the bottleneck no 200,000-cycle window shows the port backlogged throughout, so the port share and the port CIR are not judged; the spec's rule that a port launches at most one of the two packets in progress also keeps port shares off their weights in that case |
| Test `sched_1024_queues` (top, seed 1) fails | every port keeps its rate and every queue is served, but 20 queues are not shown backlogged through the window, so the test's own load check fails |
| Test `header_read_error` (top, seed 1) fails in the coverage build | under Verilator's random start the queue manager's assertion `a_sp_req_stable` fires after a segment is abandoned: the spill engine withdraws a pop request that the queue manager has not yet accepted when its turn aborts; the run is listed in `dv/coverage/known_failures.txt` and passes in the simulator |
| Spill rate of short packets | two-cell packets spill at 0.214 cells per cycle against the 0.294 that a 100GbE port needs (spill unit test split_tail), the same per-packet limit as one-cell packets; no test in the list judges the two-cell rate |
| 64-byte multicast to one or two queues | a multicast packet holds the decision slot for its copies plus two cycles, so 64-byte multicast to groups of one or two queues is accepted at 191.7 and 143.75 Mpps and cannot fill 200 Gb/s of egress (the specification states the budget) |
| Per-queue STRICT and QUANTUM after a commit | the scheduler copies them by a sweep of its read port, so they take effect up to 1,025 cycles after the commit instead of in the next cycle |
| Mutant 43 (scheduler) waived | no test flips a backlogged weighted queue's STRICT bit at a commit while its covered-state flag matters |
| Mutant 4 (ingress) waived | equivalent: the reset value it changes is never read, but its eqy proof no longer finishes within 20 minutes since the beat FIFO moved to RAM |
| Queue order proof | `make formal` proves queue order in the queue manager only to a depth of 16 cycles, so order after a splice and a third launch of a queue are checked in simulation only |
| Copies-left table | its 65,536 three-bit counts map to 512 register-file tiles of 128 x 64 bits through the RAM wrapper; packing eight counts per word would cut this |
| Multicast in DRAM block attribution | when a multicast copy is the first packet of a DRAM block, the testbench's block decoder and the model give it to the first spill-enabled member of its group, so tests keep one spilling member per group |
| Watermark checks with spill running | the model's lower bound of a watermark leaves out copies that may be spilled, so with spill running a low reading passes (in `spill_refill_mixed` a pool read of 3,724 had a lower bound of 54); without spill most bounds are exact |
| Group table changed in traffic | no test changes a multicast group at a commit while packets of that group are arriving |
| Strict port behind a second packet of its own | a port counts as ready while its earlier packet is walking, so when the strict port is idle a second packet of a lower port can take the other egress slot and a strict packet that arrives just after waits for it |
| Assertions right after a one-cycle reset | the simulator starts an assertion attempt in a cycle where its `disable iff` condition holds, so assertions of some units could fire after a reset of one cycle; the replication unit's handshake assertions test the reset in their condition as well |
| `make pnr` | not built yet; it fails with a message, and no layout has been run |
| Synthesis timing | the layout estimate misses 1.739 ns by 85 ps on the full design (the best run, before multicast, missed by 1 ps); two attempts at the clock were made, and the ideal-wire report is far negative on high fan-out nets into RAM pins and admission; no layout was run |
