# Shehnai-TM

Shehnai-TM is a 200 Gb/s shared-buffer traffic manager in synthesizable SystemVerilog. Packets arrive as
64-byte cells, two per beat, on a 1024-bit AXI4-Stream, are admitted against per-queue, per-pool and
per-ingress-class limits, are held in a 4 MB on-chip cell buffer, and leave on a second 1024-bit
AXI4-Stream under the scheduler. Firmware configures the block over APB4, and every mode takes effect
atomically at a commit. The block runs on one 575 MHz clock, and the reference flow is ASAP7.

```
                     +-------------+      +-------------------------------+
 ingress stream ---->|   ingress   |----->|          cell buffer          |
 (1024 bit, tuser)   | beat FIFO   |      | 32 banks x 2048 cells, links, |
                     +------+------+      | counts, free FIFOs            |
                            |             +------+---------------+--------+
                     request| decision           | pairs         ^ reads
                     +------v------+             |               |
   o_pfc_xoff <------+  admission  |<-- release -+--+     +------+------+
                     |  counters   |                |     |   dequeue   |----> egress stream
                     +-------------+                |     | 2 walks,    |      (TDEST = port)
                            | descriptor            |     | skid store  |
                     +------v------+   launch   +---+-----+---^---------+
                     |queue manager|<-----------+ scheduler |   descriptor
                     | H/T lists   |----------->| (flat)    |<-- i_credit_return
                     +-------------+   events   +-----------+
                                                             APB4 ---> registers (shadow/active)
```

## Features that work

- Ingress stream with sideband checks: length outside 64 to 9,216 bytes and ports 6 and 7 are discarded
  and counted, TLAST early closes the packet and releases the cells never received, TLAST late discards
  the extra beats, and the error flag reaches the egress stream.
- Admission with one decision per cycle: descriptor reserve, per-queue minimum guarantees, four service
  pools, static and dynamic thresholds, PFC headroom with XOFF/XON hysteresis (headroom released
  first), WRED with ECN marking, and the counter transition table for admission, launch and early TLAST.
- Cell buffer of 65,536 cells in 32 single-port banks with per-bank free FIFOs, reference counts and a
  late five-to-three bank select, so reads never stall.
- Queue manager with 65,536 descriptors and same-queue bypass on both sides, so one queue can be
  launched every three cycles.
- Flat scheduler: round robin over the backlogged queues of each port (queue ranges of the eight classes
  of the port), exact credit check with the head packet's beats, one launch per cycle over the ports.
- Dequeue with two walking packets, interleaved beats of different ports, and TREADY back-pressure.
- Registers: the full map with shadow and active copies, commit with a background refresh of the
  per-queue tables, INIT_DONE, COMMIT_DONE, interrupts, clear-on-read error counters and watermarks.

## Measured results

Throughput is measured at the egress stream with one MAC model per port draining at its line rate
(ports 0 to 3 at 25 Gb/s, port 4 at 100 Gb/s) and counting 20 bytes of wire overhead per packet. The
figures are from seed 1.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Throughput, 64-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_64` |
| Throughput, 65-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_65` |
| Throughput, 66-byte packets | 200 Gb/s, no drops | 199.98 Gb/s, no drops | `make test UNIT=top TEST=line_rate_66` |
| Throughput, 129-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_129` |
| Throughput, 1,500-byte packets | 200 Gb/s, no drops | 200.00 Gb/s, no drops | `make test UNIT=top TEST=line_rate_1500` |
| Throughput, 9,216-byte packets | 200 Gb/s, no drops | 199.99 Gb/s, no drops | `make test UNIT=top TEST=line_rate_9216` |
| Throughput, size mix | 200 Gb/s, no drops | 199.68 Gb/s, no drops | `make test UNIT=top TEST=line_rate_mix` |
| Headroom for 65-byte packets at 100 Gb/s | no lossless drop | 592 cells needed and held | `make test UNIT=admit TEST=headroom_65b` |
| Full-size synthesis, slow corner | 1.739 ns | met with 51 ps by the layout estimate, 418,499 cells, 46,790 registers | `make synth` |

The synthesis figure is the tool's estimate with wires, clock tree and port buffers. Its ideal-wire
report before any buffering shows the launch path from the scheduler into the queue manager's RAM
addresses at -7.6 ns, dominated by unbuffered fan-out to the RAM macros, so the figure is not sign-off.
No layout was run.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis views of `sht_top` |
| `make test` | every unit and top-level test of `dv/unit/list.txt` and `dv/tests/list.txt` |
| `make test UNIT=top TEST=smoke SEED=1` | one top-level test (`UNIT=<unit>` for a unit test) |
| `make elab` | elaboration lint: no latch, combinational loop, undriven or multiply driven net |
| `make synth` | full-size synthesis and timing at the slow corner |
| `make mutants` | the mutant table of the units whose tests pass (see `dv/mutants/README.rst`) |
| `make model` | the Murphi models of the migration protocol (needs rumur) |

The commands of the simulator, synthesis and equivalence tools are kept in `tools/`, whose README gives
their versions and which tool runs each step. The specification is `doc/interface.rst`, the unit
structure is in `doc/microarchitecture.rst`, and the register header is `include/sht_regs.h`.

## Verification

Every unit has its own self-checking testbench under `dv/unit/`, with a model written in the testbench.
The top-level testbench in `dv/tb/` drives the ports only and checks against the transaction-level C
reference model in `dv/model/` (admission with the exact counter table and LFSR, per-queue order and
bytes, scheduler share bookkeeping), which is written from the specification. Tests run from a random
start state in two-state simulation, and a few listed runs start in four-state simulation. The test
plan is `doc/test_plan.rst`, and the design review table is `doc/design_review.rst`. The migration
protocol and the queue manager pipeline are model-checked in Murphi (`make model`, see
`doc/models.rst`; the Debian package is `rumur`).

## Known issues

| Item | Reason |
|---|---|
| Spill, refill, DRAM block manager, spill arbiter | not built; the AXI4 master stays idle and queues stay on chip |
| Multicast replication | not built; multicast packets are discarded and counted in MCAST_DISCARD_CNT |
| Class level, DWRR, pause gating and shapers of the scheduler | not built; the scheduler is flat (round robin per port) |
| Per-queue statistics and watermarks | not built; the STATS window reads zero |
| Test `dwrr_shares` (top, seed 1) fails | the flat scheduler gives equal packet shares, not shares by quantum |
| Test `stats_counters` (top, seed 1) fails | the statistics unit is not built |
| Mutants 15, 16 and 17 (queue manager) survive their tests | each looks equivalent (a wider read enable whose data is never used, a term of the empty T list, a reset value of a register rewritten every cycle), but no completed equivalence proof exists and only two waivers are allowed, so the queue manager's share is not yet run in CI |
| Spill, multicast, PFC-pause, shaper, DWRR and dynamic-threshold settling targets | not measured, because the units they need are not built |
| `make coverage`, `make formal`, `make pnr` | not built yet; each fails with a message |
| Synthesis timing | met only by the synthesis tool's layout estimate (51 ps); the ideal-wire report before buffering is far negative on the launch path into the queue manager, and no layout was run |
| Reference model timing assumptions | the specification does not bound the time from launch to egress or give the cycle of an early-TLAST correction at the ports, so the model relies on quiescent points for those |
