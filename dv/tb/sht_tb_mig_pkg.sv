// Class members are set and read through object handles, which the linter does
// not follow, and the testbench widens sideband fields to int and cycle counts
// to longint on purpose. Each file holds several classes of one package.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off VARHIDDEN */

package sht_tb_mig_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;

  localparam longint DRAM_BASE = 40'h10_0000_0000;
  localparam int DRAM_REGION_BLOCKS = 8192;
  localparam int MIG_SETTLE_LIMIT = 400_000;

  class sht_mig_test extends sht_test;
    int spill_queues[$];
    int lossy_prios[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    bit errors_injected;
    int bresp_read;
    int rresp_read;
    int lost_blocks_read;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 1_500_000;
    endfunction

    function real bytes_per_cycle(real gbps);
      return gbps * 1.0e9 / 8.0 / CLOCK_HZ;
    endfunction

    function real gbps_of(real bytes, longint cycles);
      return bytes * 8.0 * CLOCK_HZ / real'(cycles) / 1.0e9;
    endfunction

    task automatic dram_latency_from_args(int default_latency);
      int value = default_latency;
      void'($value$plusargs("LATENCY=%d", value));
      env.dram.latency = value;
      $display("DRAM latency %0d cycles", value);
    endtask

    // standard queues, then the region, the refill pool and spill on the given queues
    task automatic setup_spill(int queues[$], int spill_th, int spill_exit, int refill_target,
                               int region_blocks = DRAM_REGION_BLOCKS, int refill_pool = 4096,
                               int limit = 30000);
      env.firmware.standard_setup(limit);
      env.firmware.set_refill_pool(refill_pool);
      env.firmware.set_dram(DRAM_BASE, region_blocks);
      env.firmware.set_spill_global(1'b1);
      foreach (queues[i])
        env.firmware.set_spill(queues[i], 1'b1, spill_th, spill_exit, refill_target, 1 + i % 4);
      env.dram.expect_idle = 0;
      env.firmware.commit();
      env.dram.set_region(DRAM_BASE, region_blocks);
      env.counters.migration = 1;
      spill_queues = queues;
    endtask

    task automatic spill_enable(int q, bit enable);
      bit [31:0] value;
      env.apb.read(REG_QCFG + 20'(16 * q + 4), value);
      value[7] = enable;
      env.firmware.spill_queue[q] = enable;
      env.apb.write(REG_QCFG + 20'(16 * q + 4), value);
    endtask

    function sht_packet packet_to(int q, int min_length, int max_length);
      int prio = lossy_prios[$urandom_range(lossy_prios.size()-1)];
      return env.make($urandom_range(5), prio, q, $urandom_range(max_length, min_length));
    endfunction

    // paced traffic at gbps on the wire, spread over the queues
    task automatic offer(int queues[$], real gbps, longint cycles, int min_length = 64,
                         int max_length = 1500);
      real tokens = 0.0;
      longint stop = cycle + cycles;
      sht_packet next = packet_to(queues[$urandom_range(queues.size()-1)], min_length, max_length);
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        tokens += bytes_per_cycle(gbps);
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          env.send(next);
          next = packet_to(queues[$urandom_range(queues.size()-1)], min_length, max_length);
        end
      end
    endtask

    task automatic settle_migration(string where, int idle = DRAIN_IDLE_CYCLES);
      env.settle(idle, MIG_SETTLE_LIMIT);
      env.check_counters(where);
    endtask

    task automatic read_state(int q, output int state, output int in_dram);
      bit [31:0] value;
      env.apb.read(REG_QSTAT + 20'(16 * q + 12), value);
      state = value[1:0];
      env.apb.read(REG_QSTAT + 20'(16 * q + 8), value);
      in_dram = value[16:0];
    endtask

    task automatic read_error_counters();
      bit [31:0] value;
      env.apb.read(REG_BRESP_ERR_CNT, value);
      bresp_read += value;
      env.apb.read(REG_RRESP_ERR_CNT, value);
      rresp_read += value;
      env.apb.read(REG_DRAM_LOST_BLOCKS, value);
      lost_blocks_read += value;
    endtask

    // +MIG_TRACE=N: every N cycles until stop, the DRAM bus rates and, per
    // queue, its egress rate and blocks read back. +MIG_TRACE_REGS adds the
    // state and counters of each queue, read over APB, which moves decision
    // slots and so changes the run.
    task automatic trace_migration(int queues[$], longint stop);
      int period = 0;
      longint last_cycle = cycle;
      longint last_w = env.dram.w_beats;
      longint last_r = env.dram.r_beats;
      real last_unused = env.dram.budget_unused;
      longint last_bytes[1024];
      longint last_idle[6];
      longint last_wire[6];
      longint last_blocks[1024];
      longint last_cells[1024];
      bit registers = $test$plusargs("MIG_TRACE_REGS");
      if (!$value$plusargs("MIG_TRACE=%d", period) || period <= 0) return;
      foreach (queues[i]) begin
        last_bytes[queues[i]] = env.egress.queue_bytes[queues[i]];
        last_blocks[queues[i]] = env.dram.queue_blocks_read[queues[i]];
        last_cells[queues[i]] = env.dram.queue_cells_read[queues[i]];
      end
      foreach (last_idle[p]) begin
        last_idle[p] = env.egress.mac[p].idle_cycles;
        last_wire[p] = env.egress.mac[p].drained_wire_bytes;
      end
      while (cycle + period < stop) begin
        string line;
        longint span;
        env.wait_cycles(period);
        span = cycle - last_cycle;
        line = $sformatf(
            "trace %0d: dram write %.1f read %.1f unused %.1f B/cycle, %0d writes %0d reads out",
            cycle,
            64.0 * real'(env.dram.w_beats - last_w) / real'(span),
            64.0 * real'(env.dram.r_beats - last_r) / real'(span),
            (env.dram.budget_unused - last_unused) / real'(span),
            env.dram.spill_writes_out,
            env.dram.refill_reads_out
        );
        foreach (queues[i]) begin
          int q = queues[i];
          int port = q / 64;
          int state;
          int in_dram;
          bit [31:0] onchip;
          if (registers) begin
            env.apb.read(REG_QSTAT + 20'(16 * q), onchip);
            read_state(q, state, in_dram);
            line = {line, $sformatf(" | q%0d s%0d O %0d DQ %0d", q, state, onchip[16:0], in_dram)};
          end else begin
            line = {line, $sformatf(" | q%0d", q)};
          end
          line = {line, $sformatf(
                  " eg %.2f wire %.2f idle %.1f%% blk %0d of %.1f",
                  gbps_of(real'(env.egress.queue_bytes[q] - last_bytes[q]), span),
                  gbps_of(real'(env.egress.mac[port].drained_wire_bytes - last_wire[port]), span),
                  100.0 * real'(env.egress.mac[port].idle_cycles - last_idle[port]) / real'(span),
                  env.dram.queue_blocks_read[q] - last_blocks[q],
                  env.dram.queue_blocks_read[q] == last_blocks[q] ? 0.0 :
                  real'(env.dram.queue_cells_read[q] - last_cells[q]) /
                  real'(env.dram.queue_blocks_read[q] - last_blocks[q])
                  )};
          last_bytes[q] = env.egress.queue_bytes[q];
          last_blocks[q] = env.dram.queue_blocks_read[q];
          last_cells[q] = env.dram.queue_cells_read[q];
        end
        $display("%s", line);
        last_cycle = cycle;
        last_w = env.dram.w_beats;
        last_r = env.dram.r_beats;
        last_unused = env.dram.budget_unused;
        foreach (last_idle[p]) begin
          last_idle[p] = env.egress.mac[p].idle_cycles;
          last_wire[p] = env.egress.mac[p].drained_wire_bytes;
        end
      end
    endtask

    function void expect_spill(string where);
      tb_check(env.dram.packets_spilled > 0, $sformatf("%s: no packet was written to DRAM", where));
      tb_check(env.dram.blocks_read > 0, $sformatf("%s: no block was read back from DRAM", where));
    endfunction

    // after the drain: every queue NORMAL with nothing in DRAM or the refill
    // pool, the bus idle and, without injected errors, every block read back
    task automatic check_migration_idle(string where);
      bit [31:0] value;
      int state;
      int in_dram;
      tb_check(env.dram.outstanding() == 0, $sformatf(
               "%s: %0d AXI bursts still outstanding", where, env.dram.outstanding()));
      foreach (spill_queues[i]) begin
        read_state(spill_queues[i], state, in_dram);
        tb_check(state == 0 && in_dram == 0, $sformatf(
                 "%s: queue %0d in state %0d with %0d cells in DRAM",
                 where,
                 spill_queues[i],
                 state,
                 in_dram
                 ));
      end
      env.apb.read(REG_REFILL_POOL_USED, value);
      tb_check(value == 0, $sformatf("%s: REFILL_POOL_USED is %0d", where, value));
      env.apb.read(REG_FREE_CELLS, value);
      tb_check(value == 65536, $sformatf("%s: FREE_CELLS is %0d", where, value));
      env.apb.read(REG_STATUS, value);
      tb_check(!value[2], $sformatf("%s: STATUS.DRAM_LOST still set", where));
      if (!errors_injected) begin
        tb_check(env.dram.blocks_in_use == 0, $sformatf(
                 "%s: %0d written blocks never read back", where, env.dram.blocks_in_use));
        tb_check(sht_model_stat(STAT_SPILLED) == sht_model_stat(STAT_REFILLED), $sformatf(
                 "%s: %0d packets written to DRAM, %0d read back",
                 where,
                 sht_model_stat(
                     STAT_SPILLED
                 ),
                 sht_model_stat(
                     STAT_REFILLED
                 )
                 ));
        tb_check(sht_model_stat(STAT_LOST) == 0, $sformatf(
                 "%s: %0d packets lost with no DRAM error", where, sht_model_stat(STAT_LOST)));
      end
    endtask

    // a written block of a segment that was not abandoned is read back
    function void check_blocks_read();
      int unread = 0;
      foreach (env.dram.block_of[b]) begin
        int q = env.dram.block_of[b].qid;
        if (!env.dram.block_of[b].decoded || env.dram.block_of[b].abandoned ||
            env.dram.block_of[b].late == sht_dram_model::LATE_UNDECIDED || q < 0)
          continue;
        check_count++;
        if (env.dram.block_of[b].landed_parts == 4'hF) continue;
        unread++;
        if (unread <= 8)
          tb_error($sformatf(
                   "block %0d of queue %0d, written from cycle %0d and not of an abandoned segment, has bursts %04b of 4 read back",
                   b,
                   q,
                   env.dram.block_of[b].accepted,
                   env.dram.block_of[b].landed_parts
                   ));
      end
      if (unread > 8)
        tb_error($sformatf("%0d blocks of segments that were not abandoned never read back", unread
                 ));
    endfunction

    task automatic finish_migration();
      env.finish_traffic();
      check_migration_idle("end of test");
      mig_summary();
    endtask

    function void mig_summary();
      $display(
          "dram: %0d packets and %0d cells spilled, %0d blocks written, %0d read, %0d ring writes, %0d ring reads",
          env.dram.packets_spilled, env.dram.cells_spilled, env.dram.blocks_written,
          env.dram.blocks_read, env.dram.ring_writes, env.dram.ring_reads);
      $display(
          "dram: at most %0d spill writes and %0d refill reads outstanding, %0d blocks in use, %0d reads out of order, %0d interleaved beats",
          env.dram.max_spill_writes_out, env.dram.max_refill_reads_out, env.dram.max_blocks_in_use,
          env.dram.out_of_order_reads, env.dram.interleaved_beats);
      $display("dram: %0d blocks left undecided, %0d decided from the bus, %0d blocks guessed",
               env.dram.undecided_blocks, env.dram.decided_later, env.dram.ambiguous_blocks);
      $display("model: %0d spilled, %0d refilled, %0d lost (%0d never staged)", sht_model_stat(
               STAT_SPILLED), sht_model_stat(STAT_REFILLED), sht_model_stat(STAT_LOST),
               sht_model_stat(STAT_LOST_UNSTAGED));
    endfunction
  endclass

  class test_spill_refill_mixed extends sht_mig_test;
    int hold_port = -1;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      void'($value$plusargs("HOLD_PORT=%d", hold_port));
    endfunction

    // cells in use against the cells the counters hold on chip, each shared
    // cell once; the counter check compares the two exactly
    task automatic report_cells(string where);
      bit [31:0] value;
      int counted = sht_model_counter(CNT_FREE_CELLS, 0);
      env.apb.read(REG_FREE_CELLS, value);
      $display("cells %s: %0d in use, %0d counted on chip", where, BUFFER_CELLS - int'(value),
               counted == UNKNOWN ? -1 : BUFFER_CELLS - counted);
    endtask

    task automatic quiescent(string where);
      settle_migration(where);
      if (hold_port >= 0) report_cells(where);
    endtask

    // With +HOLD_PORT=p, port p is held from the start to the end, so that the
    // rest of split packets waits on chip at every quiescent point.
    virtual task body();
      int port0[$] = '{0, 1, 8};
      int port4[$] = '{256, 257, 264};
      int all  [$] = '{0, 1, 8, 256, 257, 264};
      int held = hold_port >= 0 ? hold_port : 4;
      setup_spill(all, 64, 32, 96);
      env.egress.tready_low_percent = 20;
      if (hold_port >= 0) env.block_port(hold_port);
      for (int round = 0; round < 2; round++) begin
        fork
          offer(port0, 60.0, 12000, 64, round == 0 ? 1500 : 9216);
          offer(port4, 140.0, 12000, 64, round == 0 ? 1500 : 9216);
        join
        quiescent($sformatf("round %0d drained", round));
      end

      // port 4 held: H stops at its target and the rest stays in DRAM
      if (hold_port < 0) env.block_port(held);
      fork
        offer(port4, 120.0, 6000, 64, 4000);
        offer(port0, 40.0, 6000);
      join
      quiescent($sformatf("port %0d held", held));
      env.unblock_port(held);
      quiescent($sformatf("port %0d released", held));
      finish_migration();
      expect_spill("mixed traffic");
    endtask
  endclass

  // spill_bandwidth with 256- to 1,500-byte packets, spill_bandwidth_64 with
  // 64-byte packets
  class test_spill_bandwidth extends sht_mig_test;
    int min_length;
    int max_length;

    function new(string test_name, sht_env environment, int shortest = 256, int longest = 1500);
      super.new(test_name, environment);
      min_length = shortest;
      max_length = longest;
    endfunction

    virtual task body();
      int port4[$] = '{256, 257, 258, 259};
      int others[$] = '{0, 64, 128, 192};
      int all[$] = '{256, 257, 258, 259, 0, 64, 128, 192};
      longint window = 30000;
      longint warmup = 8000;
      longint w0, r0, t0;
      real used, spill_gbps, refill_gbps;
      void'($value$plusargs("CYCLES=%d", window));
      setup_spill(all, 32, 16, 64);
      fork
        offer(port4, 150.0, warmup + window + 1000, min_length, max_length);
        offer(others, 48.0, warmup + window + 1000, 64, max_length);
      join_none
      env.wait_cycles(int'(warmup));
      t0 = cycle;
      w0 = env.dram.w_beats;
      r0 = env.dram.r_beats;
      env.wait_cycles(int'(window));
      spill_gbps = gbps_of(real'(env.dram.w_beats - w0) * 64.0, cycle - t0);
      refill_gbps = gbps_of(real'(env.dram.r_beats - r0) * 64.0, cycle - t0);
      used = real'(env.dram.w_beats - w0 + env.dram.r_beats - r0) * 64.0 / real'(cycle - t0);
      $display(
          "dram bandwidth: write %0.1f Gb/s, read %0.1f Gb/s, together %0.1f bytes per cycle, %0.1f%% of the %0.1f peak",
          spill_gbps, refill_gbps, used, 100.0 * used / env.dram.bytes_per_cycle,
          env.dram.bytes_per_cycle);
      tb_check(used >= 0.6 * env.dram.bytes_per_cycle, $sformatf(
               "spill and refill used %0.1f bytes per cycle, below 60%% of %0.1f",
               used,
               env.dram.bytes_per_cycle
               ));
      tb_check(spill_gbps > 0.0 && refill_gbps > 0.0, "spill and refill were not both running");
      wait fork;
      finish_migration();
    endtask
  endclass

  // egress of one queue from DRAM, with the MAC of its port never running dry
  class sht_drain_test extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic drain_without_gap(int port, int q, int packets, int length, int refill_target);
      longint first_beat = -1;
      longint last_beat;
      longint gap_cycles = 0;
      longint bytes0 = 0;
      int state;
      int in_dram;
      int sent_seq;
      bit [31:0] value;
      env.block_port(port);
      for (int i = 0; i < packets; i++) env.send(packet_to(q, length, length));
      sent_seq = int'(env.ledger.next_seq[q]) - 1;
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("queue held");

      // refill stops at REFILL_TARGET, a burst of 8 over it and one partly landed packet
      env.apb.read(REG_QCFG + 20'(16 * q + 12), value);
      tb_check(value[15:0] == refill_target, $sformatf("QCFG_REFILL[%0d] reads 0x%08h", q, value));
      env.apb.read(REG_REFILL_POOL_USED, value);
      tb_check(value <= refill_target + 7 + 143, $sformatf(
               "port %0d held: %0d refill cells on chip for queue %0d, REFILL_TARGET is %0d",
               port,
               value,
               q,
               refill_target
               ));
      read_state(q, state, in_dram);
      $display("queue %0d held: state %0d, %0d cells in DRAM, %0d blocks written, %0d read back",
               q, state, in_dram, env.dram.blocks_written, env.dram.blocks_read);
      tb_check(in_dram > 0, $sformatf("queue %0d has no cells in DRAM before the drain", q));
      env.unblock_port(port);

      // the MAC starts on the held beats; from its first beat on it must never be empty
      // until the last packet of the queue has been received
      while (env.egress.mac[port].fifo_bytes.size() == 0) @(negedge env.ctl.clk);
      first_beat = cycle;
      bytes0 = env.egress.mac[port].drained_wire_bytes;
      while (!(env.ledger.seen_any[q] && int'(env.ledger.last_seq_seen[q]) >= sent_seq) &&
             cycle - first_beat < MIG_SETTLE_LIMIT) begin
        @(negedge env.ctl.clk);
        if (env.egress.mac[port].fifo_bytes.size() == 0) gap_cycles++;
      end
      last_beat = cycle;
      $display("port %0d drained %0.2f Gb/s on the wire over %0d cycles, MAC empty %0d cycles",
               port, gbps_of(real'(env.egress.mac[port].drained_wire_bytes - bytes0),
                             last_beat - first_beat), last_beat - first_beat, gap_cycles);
      tb_check(
          gap_cycles == 0, $sformatf(
          "port %0d ran dry for %0d cycles while queue %0d drained from DRAM", port, gap_cycles, q
          ));
    endtask
  endclass

  class test_spill_25g_no_gap extends sht_drain_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{0};
      dram_latency_from_args(288);
      setup_spill(queues, 64, 32, 96);
      drain_without_gap(0, 0, 240, 1000, 96);
      finish_migration();
      expect_spill("25 Gb/s drain");
    endtask
  endclass

  // +LENGTH=N sets the packet size, with about 600 KB held in all
  class test_spill_100g_500ns extends sht_drain_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{256};
      int length = 1500;
      void'($value$plusargs("LENGTH=%d", length));
      dram_latency_from_args(288);
      setup_spill(queues, 1024, 512, 512);
      drain_without_gap(4, 256, 600_000 / length, length, 512);
      finish_migration();
      expect_spill("100 Gb/s drain");
    endtask
  endclass

  // One queue of port 4 is SPILLING with its port held and receives 100 Gb/s
  // of packets of one size (+LENGTH=N, 64 unless set). H is constant, so the
  // rise of QSTAT_ONCHIP over the window is the rise of T, and STATS_WMARK
  // gives its highest value. A turn may start once T holds a block's worth
  // (31 cells), and a turn at the arrival rate removes what arrives during it,
  // so T stays below two blocks' worth. The bound of four blocks (124 cells)
  // leaves two for the turn overhead. A spill rate even 10% short of the
  // arrivals raises T by over 1,000 cells in the window.
  class test_spill_100g_staging extends sht_mig_test;
    localparam int STAGING_BOUND = 124;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic sample(int q, output int state, output int in_dram, output int onchip);
      bit [31:0] value;
      read_state(q, state, in_dram);
      env.apb.read(REG_QSTAT + 20'(16 * q), value);
      onchip = value[16:0];
    endtask

    virtual task body();
      int queues[$] = '{256};
      int q = 256;
      int length = 64;
      longint warmup = 6000;
      longint window = 40000;
      longint t0;
      int state;
      int in_dram;
      int onchip;
      int start_onchip;
      int start_dram;
      int highest;
      bit [31:0] value;
      void'($value$plusargs("LENGTH=%d", length));
      void'($value$plusargs("CYCLES=%d", window));
      dram_latency_from_args(288);
      setup_spill(queues, 64, 32, 32);
      env.block_port(4);
      fork
        offer(queues, 100.0, warmup + window + 500, length, length);
      join_none
      env.wait_cycles(int'(warmup));

      sample(q, state, start_dram, start_onchip);
      tb_check(state == 1, $sformatf("queue %0d in state %0d after the warm-up", q, state));
      // the model's watermark bounds hold at quiescent points only, so a read
      // here just restarts its watermark
      env.apb.read(REG_STATS + 20'(32 * q + 24), value);
      sht_model_wmark_read(WMARK_QUEUE, q, cycle - 1);
      t0 = cycle;
      for (int slice = 1; slice <= 8; slice++) begin
        env.wait_until(t0 + window * slice / 8);
        sample(q, state, in_dram, onchip);
        $display("cycle %0d: queue %0d state %0d, %0d cells on chip, %0d in DRAM", cycle, q,
                 state, onchip, in_dram);
        tb_check(state == 1, $sformatf("queue %0d left SPILLING in the window", q));
      end
      env.apb.read(REG_STATS + 20'(32 * q + 24), value);
      sht_model_wmark_read(WMARK_QUEUE, q, cycle - 1);
      highest = int'(value[16:0]);
      $display(
          "%0d-byte packets at 100 Gb/s: on chip %0d cells at the start, at most %0d, so T rose by %0d (bound %0d); %0d cells went to DRAM",
          length, start_onchip, highest, highest - start_onchip, STAGING_BOUND,
          in_dram - start_dram);
      tb_check(highest - start_onchip <= STAGING_BOUND, $sformatf(
               "T of queue %0d rose by %0d cells while SPILLING at 100 Gb/s, bound %0d",
               q,
               highest - start_onchip,
               STAGING_BOUND
               ));
      tb_check(in_dram > start_dram, "no cell went to DRAM in the window");
      wait fork;
      env.unblock_port(4);
      settle_migration("port 4 released");
      finish_migration();
      expect_no_drops();
      expect_spill("100 Gb/s spill");
    endtask
  endclass

  class test_respill_during_refill extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{256};
      int state;
      int in_dram;
      int respills = 0;

      // a long latency keeps the segment in DRAM through the two commits,
      // whatever the refill target
      env.dram.latency = 1500;
      setup_spill(queues, 64, 32, 96);
      for (int round = 0; round < 3; round++) begin
        bit closing_seen = 0;
        // spill with port 4 held, so the segment is long
        env.block_port(4);
        offer(queues, 150.0, 3000, 64, 1500);
        env.wait_cycles(300);

        // spill off: the queue closes while refill reads its segment
        spill_enable(256, 1'b0);
        env.firmware.commit();
        env.unblock_port(4);
        env.wait_cycles(200 + 300 * round);
        read_state(256, state, in_dram);
        closing_seen = state == 2;
        $display("round %0d: spill off, state %0d, %0d cells in DRAM", round, state, in_dram);

        // spill on again with a burst, before S has drained
        spill_enable(256, 1'b1);
        env.firmware.commit();
        fork
          offer(queues, 180.0, 2000, 64, 1500);
          for (longint poll_end = cycle + 3000; cycle < poll_end;) begin
            read_state(256, state, in_dram);
            if (closing_seen && state == 1 && in_dram > 0) begin
              respills++;
              break;
            end
            closing_seen = closing_seen || state == 2;
          end
        join
        settle_migration($sformatf("round %0d drained", round));
      end
      finish_migration();
      expect_spill("re-spill");
      tb_check(respills > 0, "no queue went from CLOSING back to SPILLING with cells in DRAM");
    endtask
  endclass

  class test_axi_read_ooo extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{0, 8, 64, 72, 128, 136, 256, 264};
      env.dram.latency = 60;
      env.dram.latency_jitter = 500;
      env.dram.ready_percent = 50;
      setup_spill(queues, 48, 24, 200);
      for (int p = 0; p < 5; p++) env.block_port(p);
      offer(queues, 180.0, 10000, 64, 3000);
      settle_migration("ports held");
      for (int p = 0; p < 5; p++) env.unblock_port(p);
      fork
        offer(queues, 120.0, 10000, 64, 3000);
      join
      settle_migration("after out-of-order reads");
      finish_migration();
      expect_spill("out-of-order reads");
      tb_check(env.dram.out_of_order_reads > 0, "no read burst returned out of order");
      tb_check(env.dram.interleaved_beats > 0, "no read beats were interleaved");
    endtask
  endclass

  class test_lossy_to_lossless_commit extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{8, 9};
      int prio = 3;
      int polls = 0;
      int busy_polls = 0;
      bit [31:0] value = 0;
      longint stop;
      longint done_at;

      // a long latency keeps the class in DRAM for a while, whatever the refill target
      env.dram.latency = 2000;
      setup_spill(queues, 48, 24, 64);
      env.firmware.set_prio_pool(prio, 1);
      env.firmware.set_pool(1, 8000);
      env.firmware.commit();

      // packets of prio 1 and 3 spill from queues 8 and 9 while port 0 is held
      lossy_prios = '{1, 3};
      env.block_port(0);
      offer(queues, 100.0, 4000, 64, 1500);

      // prio 3 becomes lossless with traffic running: its packets are in T,
      // in the spill pipe and in DRAM
      fork
        offer(queues, 60.0, 3000, 64, 600);
        begin
          env.wait_cycles(500);
          for (int p = 0; p < 6; p++) begin
            env.firmware.set_iclass(p * 8 + prio, 1000, 800, 600);
            env.firmware.set_class_mode(p, 8'(1 << prio));
          end
          env.apb.write(REG_COMMIT, 32'h1);
          env.firmware.lossless_active.push_back(env.firmware.lossless_mask());
          env.firmware.lossless_from.push_back(env.apb.last_commit_cycle);
          env.apb.tables_ready = 0;
        end
      join
      lossy_prios = '{1};

      // COMMIT_DONE low while a class now lossless has cells in DRAM, first
      // with port 0 held and then while it drains
      stop = cycle + 20000;
      while (cycle < stop && !value[1]) begin
        int in_dram = 0;
        for (int p = 0; p < 6; p++) in_dram += env.dram.class_cells[p*8+prio];
        env.apb.read(REG_STATUS, value);
        polls++;
        if (in_dram > 0 && !value[2]) begin
          busy_polls++;
          tb_check(!value[1], $sformatf(
                   "COMMIT_DONE set while %0d cells of lossless prio %0d are in DRAM", in_dram, prio
                   ));
        end
        if (polls == 500) env.unblock_port(0);
      end
      env.unblock_port(0);
      env.apb.tables_ready = 1;
      for (int i = 0; i < 5000 && !value[1]; i++) env.apb.read(REG_STATUS, value);
      done_at = cycle;
      tb_check(value[1], "COMMIT_DONE never rose after the lossless classes left DRAM");
      settle_migration("after the drain");

      // once COMMIT_DONE is seen, no cell of the class may be written again
      for (int p = 0; p < 6; p++)
        tb_check(env.dram.class_written_at[p*8+prio] < done_at, $sformatf(
                 "cell of class %0d written to DRAM at %0d, COMMIT_DONE was seen at %0d",
                 p * 8 + prio,
                 env.dram.class_written_at[p*8+prio],
                 done_at
                 ));
      tb_check(busy_polls > 0, "no STATUS read found a lossless class with cells in DRAM");
      $display("STATUS polled %0d times, %0d with lossless cells in DRAM", polls, busy_polls);
      finish_migration();
      expect_spill("lossy to lossless");
    endtask
  endclass

  class test_refill_pool_deadlock extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{0, 64, 128, 192, 256, 257};
      int pool = 288;
      int highest = 0;
      bit [31:0] value;
      longint stop;
      setup_spill(queues, 256, 128, 200, DRAM_REGION_BLOCKS, pool);
      for (int p = 0; p < 5; p++) env.block_port(p);
      for (int i = 0; i < 12; i++) foreach (queues[j]) env.send(packet_to(queues[j], 9216, 9216));
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("jumbo packets held");
      for (int p = 0; p < 5; p++) env.unblock_port(p);
      stop = cycle + 60000;
      while (cycle < stop && env.egress.packets_received < env.ingress.packets_sent) begin
        env.apb.read(REG_REFILL_POOL_USED, value);
        if (value > highest) highest = value;
        tb_check(value <= pool, $sformatf("REFILL_POOL_USED %0d above its size %0d", value, pool));
      end
      $display("refill pool: highest use %0d of %0d cells", highest, pool);
      settle_migration("jumbo packets drained");
      finish_migration();
      expect_spill("refill pool");
      tb_check(env.egress.packets_received == env.ingress.packets_sent, $sformatf(
               "%0d of %0d packets left", env.egress.packets_received, env.ingress.packets_sent));
    endtask
  endclass

  class test_partial_block_flush extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues  [$] = '{0, 256};
      int latency;
      int state;
      int in_dram;
      dram_latency_from_args(288);
      latency = env.dram.latency;
      setup_spill(queues, 16, 8, 24);

      // a queue that never closes must still write and read back its last block
      env.firmware.set_spill(0, 1'b1, 16, 0, 24);
      env.firmware.commit();
      env.block_port(0);
      for (int i = 0; i < 60; i++) env.send(packet_to(0, 64, 400));
      env.settle(200, MIG_SETTLE_LIMIT);
      env.unblock_port(0);
      env.settle(200, MIG_SETTLE_LIMIT);
      for (int i = 0; i < 6; i++) begin
        sht_packet p = packet_to(0, 64, 300);
        longint sent_at = cycle;
        env.send(p);
        while (!env.ledger.received.exists(
            p.id
        ) && cycle - sent_at < 20 * latency + 5000)
        @(negedge env.ctl.clk);
        read_state(0, state, in_dram);
        tb_check(env.ledger.received.exists(p.id), $sformatf(
                 "packet %0d to spilling queue 0 (state %0d) not out %0d cycles after it came in",
                 p.id,
                 state,
                 cycle - sent_at
                 ));
      end
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("trickle to a spilling queue");
      env.firmware.set_spill(0, 1'b1, 16, 8, 24);
      env.firmware.commit();

      // spill turned off during a turn, with a packet staged and writes outstanding
      for (int round = 0; round < 6; round++) begin
        env.block_port(4);
        fork
          offer('{256}, 150.0, 3000, 64, 2000);
          begin
            env.wait_cycles(1500 + $urandom_range(1000));
            spill_enable(256, 1'b0);
            env.firmware.commit();
          end
        join
        if (round % 2 == 0) env.unblock_port(4);
        env.wait_cycles($urandom_range(latency));
        env.unblock_port(4);
        settle_migration($sformatf("closed mid-turn, round %0d", round));
        spill_enable(256, 1'b1);
        env.firmware.commit();
      end
      finish_migration();
      expect_spill("partial blocks");
    endtask
  endclass

  class test_bresp_stale_block extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{256, 0};
      bit [31:0] value;
      bit lost_seen = 0;
      env.dram.keep_on_write_error = 1;
      setup_spill(queues, 32, 16, 48, 64);

      // the region is small, so the second pass reuses blocks that hold old headers
      for (int round = 0; round < 2; round++) begin
        env.block_port(4);
        offer(queues, 150.0, 2500, 64, 1500);
        env.unblock_port(4);
        settle_migration($sformatf("clean pass %0d", round));
      end
      read_error_counters();

      errors_injected = 1;
      env.dram.errors_expected = 1;
      env.block_port(4);
      fork
        offer(queues, 150.0, 2500, 64, 1500);
        begin
          env.wait_cycles(800);
          env.dram.fail_next_writes = 1;
        end
        begin
          for (int i = 0; i < 3000 && !lost_seen; i++) begin
            env.apb.read(REG_IRQ_STATUS, value);
            lost_seen = value[IRQ_DRAM_LOST];
          end
        end
      join
      env.unblock_port(4);
      settle_migration("after the failed write");
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_BRESP_ERR] && value[IRQ_DRAM_LOST], $sformatf(
               "IRQ_STATUS 0x%03h lacks BRESP_ERR or DRAM_LOST", value));
      tb_check(lost_seen, "IRQ_STATUS.DRAM_LOST not set while the failed write was handled");
      read_error_counters();
      tb_check(bresp_read == 1, $sformatf(
               "BRESP_ERR_CNT counted %0d failed bursts, 1 failed", bresp_read));
      tb_check(lost_blocks_read >= 1, "DRAM_LOST_BLOCKS did not count the failed block");
      tb_check(env.dram.abandoned_segments == 1, $sformatf(
               "%0d segments abandoned after one failed write", env.dram.abandoned_segments));
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      finish_migration();
      $display("DRAM_LOST_BLOCKS %0d, %0d packets lost", lost_blocks_read, sht_model_stat(STAT_LOST
               ));
    endtask
  endclass

  class test_header_read_error extends sht_mig_test;
    bit mid_spill;

    function new(string test_name, sht_env environment, bit during_spill);
      super.new(test_name, environment);
      mid_spill = during_spill;
    endfunction

    virtual task body();
      int queues[$] = '{256};
      bit [31:0] value;
      bit lost_seen = 0;
      errors_injected = 1;
      env.dram.errors_expected = 1;
      setup_spill(queues, 32, 16, 48);
      env.firmware.set_prio_pool(5, 2);
      env.firmware.commit();

      // failed data beats land, and their packets leave with err set
      env.dram.fail_data_beats = 3;
      env.block_port(4);
      offer(queues, 150.0, 2500, 64, 1500);
      env.unblock_port(4);
      settle_migration("data beats failed");
      read_error_counters();
      tb_check(rresp_read == 3, $sformatf(
               "RRESP_ERR_CNT is %0d after three failed data beats", rresp_read));
      tb_check(sht_model_stat(STAT_LOST) == 0, "packets lost after failed data beats");

      // one failed header is read again and nothing is lost
      env.dram.fail_header = 1;
      env.block_port(4);
      offer(queues, 150.0, 2500, 64, 1500);
      env.unblock_port(4);
      settle_migration("header read once more");
      read_error_counters();
      tb_check(rresp_read == 4, $sformatf(
               "RRESP_ERR_CNT is %0d after one more failed header", rresp_read));
      tb_check(sht_model_stat(STAT_LOST) == 0, "packets lost after a header read once more");
      env.apb.read(REG_STATUS, value);
      tb_check(!value[2], "DRAM_LOST set by a header that was read again");
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(!value[IRQ_DRAM_LOST], "IRQ_STATUS.DRAM_LOST set by a header that was read again");

      // the header fails twice: the segment is abandoned
      env.dram.fail_header = 2;
      env.dram.fail_header_block = -1;
      if (!mid_spill) env.block_port(4);
      fork
        offer(queues, mid_spill ? 140.0 : 150.0, mid_spill ? 12000 : 2500, 64, 1500);
        begin
          if (!mid_spill) begin
            env.wait_cycles(2600);
            env.unblock_port(4);
          end
          // STATUS.DRAM_LOST clears as soon as no queue has cells in DRAM, so
          // the sticky interrupt bit is polled
          for (int i = 0; i < 6000 && !lost_seen; i++) begin
            env.apb.read(REG_IRQ_STATUS, value);
            lost_seen = value[IRQ_DRAM_LOST];
          end
          // a commit is not held up by the untrusted class counts
          if (lost_seen) begin
            env.firmware.commit(4000);
            env.apb.read(REG_STATUS, value);
            $display("commit with DRAM_LOST set: STATUS 0x%08h", value);
          end
        end
      join
      settle_migration("after the abandoned segment");
      tb_check(lost_seen, "IRQ_STATUS.DRAM_LOST not set after a header failed twice");
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_RRESP_ERR] && value[IRQ_DRAM_LOST], $sformatf(
               "IRQ_STATUS 0x%03h lacks RRESP_ERR or DRAM_LOST", value));
      read_error_counters();
      tb_check(rresp_read == 6, $sformatf("RRESP_ERR_CNT counted %0d bursts, 6 failed", rresp_read
               ));
      tb_check(env.dram.abandoned_segments == 1, $sformatf(
               "%0d segments abandoned", env.dram.abandoned_segments));
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      finish_migration();

      // classes that had cells in the lost segment can be made lossless
      for (int p = 0; p < 6; p++) begin
        env.firmware.set_iclass(p * 8 + 5, 400, 300, 600);
        env.firmware.set_class_mode(p, 8'h20);
      end
      env.firmware.commit(8000);
    endtask
  endclass

  // A header that fails on its first read together with beat 1 of that read,
  // and beat 2 that fails on the read once more, with one-cell packets. The
  // cells of burst 0 come from the first read, so the packet of slot 1 leaves
  // with err set, and the read once more gives its header only, so the packet
  // of slot 2 leaves without err. Both reads count in RRESP_ERR_CNT.
  class test_header_reread_errors extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{256};
      bit [31:0] value;
      errors_injected = 1;
      env.dram.errors_expected = 1;
      setup_spill(queues, 32, 16, 48);
      env.firmware.set_prio_pool(5, 2);
      env.firmware.commit();

      env.dram.fail_header = 1;
      env.dram.fail_header_data = 1;
      env.dram.fail_reread_data = 1;
      env.block_port(4);
      offer(queues, 40.0, 6000, 64, 64);
      env.unblock_port(4);
      settle_migration("header and data beats failed, header read once more");
      tb_check(env.egress.errored_packets == 1, $sformatf(
               "%0d packets left with err set, 1 expected (slot 1 of the failed header's block)",
               env.egress.errored_packets));
      read_error_counters();
      tb_check(env.dram.fail_header == 0 && env.dram.fail_header_data == 0 &&
                   env.dram.fail_reread_data == 0,
               "the failed header and its data beats were never read");
      tb_check(rresp_read == 2, $sformatf(
               "RRESP_ERR_CNT is %0d after a failed header read and a read once more with a failed data beat, 2 expected",
               rresp_read));
      tb_check(sht_model_stat(STAT_LOST) == 0, "packets lost after a header read once more");
      env.apb.read(REG_STATUS, value);
      tb_check(!value[2], "DRAM_LOST set by a header that was read again");
      finish_migration();
    endtask
  endclass

  class test_dram_pool_empty extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{256, 0};
      bit [31:0] value;
      int spilled_before;
      setup_spill(queues, 32, 16, 48, 24);
      env.block_port(4);
      env.block_port(0);
      offer(queues, 150.0, 5000, 64, 1500);
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("pool empty, ports held");
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_DRAM_POOL_EMPTY], $sformatf(
               "IRQ_STATUS 0x%03h lacks DRAM_POOL_EMPTY", value));
      tb_check(env.dram.max_blocks_in_use <= 23, $sformatf(
               "%0d blocks in use in a region of 23 data blocks", env.dram.max_blocks_in_use));
      env.unblock_port(4);
      env.unblock_port(0);
      settle_migration("pool empty, drained");
      check_migration_idle("after the pool ran empty");

      // the pool is whole again
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      spilled_before = env.dram.packets_spilled;
      env.block_port(4);
      offer('{256}, 150.0, 1500, 64, 1500);
      env.unblock_port(4);
      settle_migration("second pass");
      tb_check(env.dram.packets_spilled > spilled_before,
               "nothing spilled after the pool refilled");
      finish_migration();
      expect_spill("pool empty");
    endtask
  endclass

  class test_dram_pool_return extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{256, 257};
      bit [31:0] value;
      setup_spill(queues, 32, 16, 48, 64);
      for (int round = 0; round < 12; round++) begin
        int spilled_before = env.dram.packets_spilled;
        env.block_port(4);
        offer(queues, 150.0, 600, 64, 1500);
        env.unblock_port(4);
        settle_migration($sformatf("round %0d", round));
        check_migration_idle($sformatf("round %0d", round));
        tb_check(env.dram.packets_spilled > spilled_before, $sformatf(
                 "round %0d spilled nothing", round));
        env.apb.read(REG_IRQ_STATUS, value);
        tb_check(!value[IRQ_DRAM_POOL_EMPTY], $sformatf(
                 "round %0d: DRAM pool ran empty, blocks leak", round));
      end
      finish_migration();
    endtask
  endclass

  class test_ring_errors extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{256, 257, 0};
      bit [31:0] value;
      int round = 0;
      setup_spill(queues, 32, 16, 48, 512);
      env.dram.fail_ring_writes = 1;
      env.dram.fail_ring_reads  = 1;

      // spill and drain until a ring write and a ring read have failed, then twice more
      for (int extra = 0; round < 16 && extra < 2; round++) begin
        if (env.dram.ring_write_errors > 0 && env.dram.ring_read_errors > 0) extra++;
        env.block_port(4);
        env.block_port(0);
        offer(queues, 150.0, 2000, 64, 1500);
        env.unblock_port(4);
        env.unblock_port(0);
        settle_migration($sformatf("round %0d", round));
      end
      $display("%0d rounds, %0d ring writes, %0d ring reads, %0d block indices discarded", round,
               env.dram.ring_writes, env.dram.ring_reads, env.dram.discarded.size());
      tb_check(env.dram.ring_write_errors == 1, "no ring write was failed");
      tb_check(env.dram.ring_read_errors == 1, "no ring read was failed");
      read_error_counters();
      tb_check(bresp_read == env.dram.ring_write_errors && rresp_read == env.dram.ring_read_errors,
               $sformatf(
               "BRESP_ERR_CNT %0d and RRESP_ERR_CNT %0d after %0d and %0d failed ring bursts",
               bresp_read,
               rresp_read,
               env.dram.ring_write_errors,
               env.dram.ring_read_errors
               ));
      tb_check(lost_blocks_read == 128 * (env.dram.ring_write_errors + env.dram.ring_read_errors),
               $sformatf(
               "DRAM_LOST_BLOCKS is %0d after %0d failed ring bursts",
               lost_blocks_read,
               env.dram.ring_write_errors + env.dram.ring_read_errors
               ));
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_BRESP_ERR] && value[IRQ_RRESP_ERR] && !value[IRQ_DRAM_LOST], $sformatf(
               "IRQ_STATUS 0x%03h after failed ring bursts", value));
      tb_check(env.dram.abandoned_segments == 0, "a failed ring burst abandoned a segment");
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      finish_migration();
    endtask
  endclass

  class test_jumbo_exact_fit_spill extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic fill_pool(int cells);
      while (cells > 0) begin
        int n = cells >= 8 ? 8 : cells;
        env.send(env.make(0, 0, 2 * 64 + 1, 64 * n));
        cells -= n;
      end
    endtask

    virtual task body();
      int pool_size = 1000;
      int queues[$] = '{2 * 64 + 9, 2 * 64 + 10};
      sht_packet fits, short_by_one, exact_rest;
      setup_spill(queues, 64, 32, 100);
      env.firmware.set_pool(0, pool_size);
      env.firmware.commit();

      env.block_port(2);
      fill_pool(pool_size - 144);
      fits = env.make(1, 3, 2 * 64 + 9, 9216);
      env.send(fits);
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("pool filled by an exact jumbo");
      env.unblock_port(2);
      settle_migration("exact jumbo drained");

      env.block_port(2);
      fill_pool(pool_size - 143);
      short_by_one = env.make(1, 3, 2 * 64 + 9, 9216);
      env.send(short_by_one);
      exact_rest = env.make(1, 3, 2 * 64 + 10, 143 * 64);
      env.send(exact_rest);
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("jumbo one cell short");
      finish_migration();

      tb_check(env.ledger.received.exists(fits.id),
               "the jumbo frame with exactly enough cells was not delivered");
      tb_check(!env.ledger.received.exists(short_by_one.id),
               "the jumbo frame one cell short was delivered");
      tb_check(env.ledger.received.exists(exact_rest.id),
               "the 143-cell packet that fits exactly was not delivered");
      expect_spill("jumbo exact fit");
    endtask
  endclass

  class test_reset_mid_spill extends sht_mig_test;
    int reset_hold = 12;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{0, 256, 257};
      test_reset_mid_traffic resetter = new(name, env);
      bit both = 0;
      resetter.reset_hold = reset_hold;
      setup_spill(queues, 32, 16, 48);
      for (int round = 0; round < 2; round++) begin
        fork
          begin
            fork
              offer(queues, 180.0, 30000, 64, 3000);
            join_none
            for (int i = 0; i < 30000 && !both; i++) begin
              @(negedge env.ctl.clk);
              both = env.dram.spill_writes_out > 0 && env.dram.refill_reads_out > 0 && i > 3000;
            end
            tb_check(both, "never held spill writes and refill reads outstanding together");
            disable fork;
          end
        join
        $display("reset with %0d spill writes and %0d refill reads outstanding",
                 env.dram.spill_writes_out, env.dram.refill_reads_out);
        both = 0;
        env.dram.expect_idle = 1;
        resetter.reset_in_traffic(1'(round));
        setup_spill(queues, 32, 16, 48);
        offer(queues, 150.0, 6000, 64, 1500);
        settle_migration($sformatf("traffic after reset %0d", round));
      end
      finish_migration();
      expect_spill("after reset");
    endtask
  endclass

  class test_reset_pulse_spill extends test_reset_mid_spill;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      reset_hold = 1;
    endfunction
  endclass

  class test_incast_then_steady extends sht_mig_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    real steady_gbps = 24.0;

    task automatic incast_then(int q, longint steady);
      int queues[$] = '{q};
      offer(queues, 100.0, 5000, 64, 1500);
      offer(queues, steady_gbps, steady, 64, 1500);
    endtask

    virtual task body();
      int queues[$] = '{0, 64, 128, 192};
      int bystander[$] = '{256};
      int state;
      int in_dram;
      longint quiet_from;
      longint steady = 330000;
      int gbps = 24;
      if ($value$plusargs("STEADY_GBPS=%d", gbps)) steady_gbps = real'(gbps);
      // the exit threshold lies above what a queue holds while its steady
      // traffic loops through DRAM, so only the backlog keeps it spilling
      setup_spill(queues, 600, 500, 200);
      foreach (queues[i]) env.firmware.set_spill(queues[i], 1'b1, 600, 500, 200, 4);
      env.firmware.commit();

      // incast at 100 Gb/s into each 25 Gb/s port, then each queue at
      // 24 Gb/s (+STEADY_GBPS=N)
      fork
        incast_then(queues[0], steady);
        incast_then(queues[1], steady);
        incast_then(queues[2], steady);
        incast_then(queues[3], steady);
        offer(bystander, 50.0, 5000 + steady, 64, 1500);
        trace_migration({queues, bystander}, cycle + 5000 + 300000 - 200);
      join_none
      env.wait_cycles(5000 + 300000);
      quiet_from = env.dram.last_activity;
      foreach (queues[i]) begin
        bit [31:0] onchip;
        env.apb.read(REG_QSTAT + 20'(16 * queues[i]), onchip);
        read_state(queues[i], state, in_dram);
        $display("queue %0d: state %0d, %0d cells on chip, %0d in DRAM", queues[i], state, onchip,
                 in_dram);
        tb_check(state == 0, $sformatf(
                 "queue %0d still in state %0d with %0d cells in DRAM 300000 cycles after the incast",
                 queues[i],
                 state,
                 in_dram
                 ));
      end
      wait fork;
      tb_check(env.dram.last_activity <= quiet_from + 1000, $sformatf(
               "DRAM still in use at cycle %0d under steady load", env.dram.last_activity));
      finish_migration();
      expect_no_drops();
      expect_spill("incast");
    endtask
  endclass

  // A header read of queue A fails, and its read once more is accepted and
  // held by the slave. A spill write of B and then one of A fail, so both
  // segments are abandoned while that read is in flight. A is fed at once
  // and B no more, so A alone starts a new segment. The held read returns 60
  // to 450 cycles after the abandons first set DRAM_LOST, with its header
  // failing again. It belongs to A's abandoned segment, so its data must be
  // discarded and A's new segment must go on. A takes short packets and B
  // 9,216-byte ones, so that B's abandon frees many refill cells while A's
  // has few popped cells to drop. Each round drains both queues before the
  // next.
  //
  // IRQ_STATUS.DRAM_LOST is polled and cleared at each setting. The cause is
  // listed as a segment abandoned and STATUS.DRAM_LOST set, which an abandon
  // may show as two settings, so a round may see at most two per abandon. A
  // further abandon of A adds its own settings.
  class test_header_reread_abandoned extends sht_mig_test;
    localparam int QUEUE_A = 256;
    localparam int QUEUE_B = 257;
    localparam real FEED_GBPS = 86.0;
    localparam int WARMUP_CYCLES = 6000;
    localparam int STEP_WAIT = 20000;
    localparam int SETTING_WAIT = 3000;
    localparam int SETTINGS_PER_ABANDON = 2;
    localparam int RUSH_CYCLES = 1500;
    localparam int RUSH_GAP = 20;
    localparam int AFTER_ABANDON = 6000;
    localparam int DRAIN_BUDGET = 100000;
    int rounds = 6;
    bit feed_on[1024];
    sht_packet fed[$];
    longint lost_set[$];
    int undelivered[1024];

    // one round's injection, shared with the polling thread
    bit injecting;
    longint failed_b;
    longint failed_a;
    longint first_setting;
    longint released;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 3_000_000;
    endfunction

    function sht_packet fed_packet(int q);
      return q == QUEUE_B ? packet_to(q, 9216, 9216) : packet_to(q, 64, 256);
    endfunction

    task automatic send_fed(sht_packet p);
      fed.push_back(p);
      env.send(p);
    endtask

    task automatic feed(int q, real gbps);
      real tokens = 0.0;
      sht_packet next = fed_packet(q);
      while (feed_on[q]) begin
        @(negedge env.ctl.clk);
        tokens += bytes_per_cycle(gbps);
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          send_fed(next);
          next = fed_packet(q);
        end
      end
    endtask

    // short packets, so A passes SPILL_TH as soon as its abandon has made it NORMAL
    task automatic rush(int q);
      for (int i = 0; i < RUSH_CYCLES / RUSH_GAP; i++) begin
        env.wait_cycles(RUSH_GAP);
        send_fed(packet_to(q, 64, 256));
      end
    endtask

    // a setting of IRQ_STATUS.DRAM_LOST is recorded and cleared
    task automatic poll_lost();
      bit [31:0] value;
      env.apb.read(REG_IRQ_STATUS, value);
      if (value[IRQ_DRAM_LOST]) begin
        lost_set.push_back(env.apb.last_taken);
        env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST));
      end
    endtask

    function int settings_since(longint from);
      int count = 0;
      foreach (lost_set[i]) if (lost_set[i] > from) count++;
      return count;
    endfunction

    // a block of A started after its failing response and read back whole
    function bit new_segment_read(longint failed);
      foreach (env.dram.block_of[b])
      if (env.dram.block_of[b].qid == QUEUE_A && env.dram.block_of[b].started > failed &&
          env.dram.block_of[b].landed_parts == 4'hF)
        return 1;
      return 0;
    endfunction

    task automatic wait_failure(int answered, int q, ref longint failed);
      longint armed = cycle;
      env.dram.fail_queue = q;
      env.dram.fail_queue_writes = 1;
      while (env.dram.window_cycle.size() == answered && cycle - armed < STEP_WAIT)
        @(negedge env.ctl.clk);
      env.dram.fail_queue_writes = 0;
      env.dram.fail_queue = -1;
      if (env.dram.window_cycle.size() == answered) begin
        tb_error($sformatf("no spill write of queue %0d answered within %0d cycles", q, STEP_WAIT));
        return;
      end
      failed = env.dram.window_cycle[answered];
    endtask

    task automatic inject(int round);
      int reads_a = env.dram.refill_reads_of[QUEUE_A];
      int reads_b = env.dram.refill_reads_of[QUEUE_B];
      int failures = env.dram.window_cycle.size();
      longint start = cycle;
      longint armed;

      // both queues spill and are read back
      while ((cycle - start < WARMUP_CYCLES || env.dram.refill_reads_of[QUEUE_A] == reads_a ||
              env.dram.refill_reads_of[QUEUE_B] == reads_b) && cycle - start < STEP_WAIT)
        @(negedge env.ctl.clk);
      tb_check(env.dram.refill_reads_of[QUEUE_A] > reads_a &&
                   env.dram.refill_reads_of[QUEUE_B] > reads_b, $sformatf(
               "round %0d: queues %0d and %0d not both read back from DRAM within %0d cycles",
               round, QUEUE_A, QUEUE_B, STEP_WAIT));

      // the header of a block of A fails once, and its read once more is held
      armed = cycle;
      env.dram.fail_header = 2;
      env.dram.fail_header_block = -1;
      env.dram.fail_header_queue = QUEUE_A;
      env.dram.hold_reread = 1;
      while (env.dram.held_reread_at < armed && cycle - armed < STEP_WAIT) @(negedge env.ctl.clk);
      if (env.dram.held_reread_at < armed) begin
        tb_error($sformatf("round %0d: no header of queue %0d read once more within %0d cycles",
                           round, QUEUE_A, STEP_WAIT));
        env.dram.fail_header = 0;
        env.dram.hold_reread = 0;
        injecting = 0;
        return;
      end

      // a write of B fails, then one of A; B takes no more traffic
      wait_failure(failures, QUEUE_B, failed_b);
      feed_on[QUEUE_B] = 0;
      wait_failure(failures + 1, QUEUE_A, failed_a);
      if (failed_a < 0 || failed_b < 0) begin
        injecting = 0;
        return;
      end
      fork
        rush(QUEUE_A);
      join_none

      // the read returns 60 to 450 cycles after the abandons first set DRAM_LOST
      armed = cycle;
      while (first_setting < 0 && cycle - armed < SETTING_WAIT)
        @(negedge env.ctl.clk);
      tb_check(first_setting >= 0, $sformatf(
               "round %0d: IRQ_STATUS.DRAM_LOST not set within %0d cycles of the failing write responses at cycles %0d and %0d",
               round, SETTING_WAIT, failed_b, failed_a));
      released = first_setting >= 0 ? first_setting + $urandom_range(450, 60) : cycle;
      env.dram.release_reread(released);
      armed = cycle;
      while (env.dram.held_reread_done < 0 && cycle - armed < STEP_WAIT) @(negedge env.ctl.clk);
      tb_check(env.dram.held_reread_done >= 0, $sformatf(
               "round %0d: the held read once more never returned", round));
      $display(
          "round %0d: header of queue %0d read once more at cycle %0d, writes failed at %0d (queue %0d) and %0d (queue %0d), DRAM_LOST first set at %0d, held read returned at %0d",
          round, QUEUE_A, env.dram.held_reread_at, failed_b, QUEUE_B, failed_a, QUEUE_A,
          first_setting, env.dram.held_reread_done);
      injecting = 0;
    endtask

    task automatic run_round(int round);
      longint start = cycle;
      longint traffic_end;
      longint drain_start;
      int first_fed = fed.size();
      int abandoned = env.dram.abandoned_segments;
      int waiting;
      int round_lost[1024];
      bit [31:0] value;
      string settings = "";
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      failed_a = -1;
      failed_b = -1;
      first_setting = -1;
      released = -1;
      injecting = 1;
      feed_on[QUEUE_A] = 1;
      feed_on[QUEUE_B] = 1;
      fork
        feed(QUEUE_A, FEED_GBPS);
        feed(QUEUE_B, FEED_GBPS);
        inject(round);
      join_none

      // IRQ_STATUS polled until A has taken traffic for a while after its abandon
      while (injecting || cycle < failed_a + AFTER_ABANDON) begin
        poll_lost();
        if (failed_b >= 0 && first_setting < 0 && settings_since(failed_b) > 0)
          first_setting = lost_set[$];
      end
      feed_on[QUEUE_A] = 0;
      traffic_end = cycle;

      // every packet of both queues leaves or was lost with its segment
      drain_start = cycle;
      do begin
        poll_lost();
        waiting = 0;
        for (int i = first_fed; i < fed.size(); i++)
        if (!env.ledger.received.exists(fed[i].id) &&
            (fed[i].last_cycle == 0 ||
             fed[i].last_cycle >= (fed[i].qid == QUEUE_A ? failed_a : failed_b)))
          waiting++;
      end while (waiting > 0 && cycle - drain_start < DRAIN_BUDGET);
      settle_migration($sformatf("round %0d drained", round));
      poll_lost();
      check_migration_idle($sformatf("round %0d", round));

      foreach (lost_set[i])
      if (lost_set[i] > start) settings = {settings, $sformatf(" %0d", lost_set[i])};
      $display("round %0d: IRQ_STATUS.DRAM_LOST set at%s; %0d segments abandoned by failing responses",
               round, settings, env.dram.abandoned_segments - abandoned);
      tb_check(env.dram.abandoned_segments - abandoned == 2, $sformatf(
               "round %0d: %0d segments abandoned by the two failing write responses",
               round, env.dram.abandoned_segments - abandoned));
      tb_check(settings_since(start) <= SETTINGS_PER_ABANDON * (env.dram.abandoned_segments - abandoned),
               $sformatf(
               "round %0d: IRQ_STATUS.DRAM_LOST set %0d times (at cycles%s), cleared after each, for %0d abandons (queue %0d at cycle %0d, queue %0d at %0d), at most %0d expected; the held read of queue %0d's abandoned segment returned at cycle %0d with its header failing again and must change nothing",
               round, settings_since(start), settings, env.dram.abandoned_segments - abandoned,
               QUEUE_B, failed_b, QUEUE_A, failed_a,
               SETTINGS_PER_ABANDON * (env.dram.abandoned_segments - abandoned), QUEUE_A,
               env.dram.held_reread_done));
      tb_check(new_segment_read(failed_a), $sformatf(
               "round %0d: no block of queue %0d first written after its failing response at cycle %0d was read back",
               round, QUEUE_A, failed_a));

      // only packets in before their queue's failing response may be lost
      round_lost[QUEUE_A] = 0;
      round_lost[QUEUE_B] = 0;
      for (int i = first_fed; i < fed.size(); i++) begin
        sht_packet p = fed[i];
        longint failed = p.qid == QUEUE_A ? failed_a : failed_b;
        if (env.ledger.received.exists(p.id)) continue;
        round_lost[p.qid]++;
        tb_check(p.last_cycle > 0 && p.last_cycle < failed, $sformatf(
                 "round %0d: packet %0d of queue %0d, in at cycle %0d after the queue's failing write response at %0d, never left (%0d cycles after the traffic ended; the held read of queue %0d returned at %0d)",
                 round, p.id, p.qid, p.last_cycle, failed, cycle - traffic_end, QUEUE_A,
                 env.dram.held_reread_done));
      end
      foreach (spill_queues[i]) begin
        int q = spill_queues[i];
        undelivered[q] += round_lost[q];
        env.apb.read(REG_STATS + 20'(32 * q + 16), value);
        tb_check(value == undelivered[q], $sformatf(
                 "round %0d: STATS_DROPS[%0d] is %0d, %0d packets of the queue never left", round,
                 q, value, undelivered[q]));
      end
      $display("round %0d: %0d and %0d packets of queues %0d and %0d lost, drained %0d cycles after the traffic ended",
               round, round_lost[QUEUE_A], round_lost[QUEUE_B], QUEUE_A, QUEUE_B,
               cycle - traffic_end);
      read_error_counters();
      tb_check(bresp_read == env.dram.write_errors, $sformatf(
               "round %0d: BRESP_ERR_CNT counted %0d failed bursts, %0d failed", round,
               bresp_read, env.dram.write_errors));
      tb_check(rresp_read == env.dram.read_error_bursts, $sformatf(
               "round %0d: RRESP_ERR_CNT counted %0d failed read bursts, %0d failed, %0d of them after their segment was abandoned",
               round, rresp_read, env.dram.read_error_bursts,
               env.dram.read_error_bursts_abandoned));
      env.check_conservation();
    endtask

    virtual task body();
      int queues[$] = '{QUEUE_A, QUEUE_B};
      int errors_before;
      void'($value$plusargs("ROUNDS=%d", rounds));
      errors_injected = 1;
      env.dram.errors_expected = 1;
      env.dram.latency = 600;
      env.dram.latency_jitter = 600;
      env.dram.write_latency = 5;
      env.dram.write_latency_jitter = 10;
      env.firmware.standard_setup(30000);
      for (int p = 1; p < 4; p++) env.firmware.set_pool(p, 0);
      env.firmware.set_refill_pool(2000);
      env.firmware.set_dram(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.firmware.set_spill_global(1'b1);
      foreach (queues[i]) env.firmware.set_spill(queues[i], 1'b1, 320, 100, 300, 4);
      env.dram.expect_idle = 0;
      env.firmware.commit();
      env.dram.set_region(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.counters.migration = 1;
      spill_queues = queues;

      for (int round = 0; round < rounds; round++) begin
        errors_before = error_count;
        run_round(round);
        if (error_count > errors_before) break;
      end
      finish_migration();
      expect_no_drops();
      expect_spill("header read again in an abandoned segment");
    endtask
  endclass

  // Failing spill write responses on queues of port 4 close together, so
  // that a queue's abandon waits behind others while the queue restarts.
  // Each event fails the next write response of one candidate and then of
  // each blocker. A later abandon of a candidate would hide the blocks that
  // its restart lost, so the candidates take the events in turn, and only
  // the blockers and the present and next candidate get traffic. +B_FIRST
  // also fails a header of the first blocker twice, with its second read in
  // flight across the write errors.
  class test_spill_restart_abandon extends sht_mig_test;
    localparam int ROUND_CYCLES = 2000;
    localparam int PACKETS_PER_ROUND = 8;
    localparam int DRAIN_BUDGET = 150_000;
    localparam int DRAIN_POLL = 1000;
    localparam int EVENT_WAIT = 20_000;
    localparam int LOST_WAIT = 10_000;
    localparam int WARM_WAIT = 30_000;
    // the queues still spill this long before the traffic ends
    localparam int EVENT_ROOM = 8000;
    int candidates[$];
    int blockers[$];
    int queues[$];
    int rounds = 30;
    int events = 8;
    int spacing = 4000;
    bit b_first;
    int phase;
    longint traffic_start;
    int event_failures[$];

    function new(string test_name, sht_env environment);
      int candidate_count = 8;
      int blocker_count = 2;
      super.new(test_name, environment);
      timeout = 1_000_000;
      void'($value$plusargs("CANDIDATES=%d", candidate_count));
      void'($value$plusargs("BLOCKERS=%d", blocker_count));
      void'($value$plusargs("ROUNDS=%d", rounds));
      void'($value$plusargs("EVENTS=%d", events));
      void'($value$plusargs("SPACING=%d", spacing));
      b_first = $test$plusargs("B_FIRST");
      if (candidate_count < 1) candidate_count = 1;
      if (candidate_count > 60) candidate_count = 60;
      if (blocker_count < 1) blocker_count = 1;
      if (blocker_count > 3) blocker_count = 3;
      for (int i = 0; i < candidate_count + blocker_count; i++) begin
        if (i < candidate_count) candidates.push_back(4 * 64 + i);
        else blockers.push_back(4 * 64 + i);
        queues.push_back(4 * 64 + i);
      end
    endfunction

    task automatic configure();
      env.firmware.standard_setup(30000);
      for (int p = 1; p < 4; p++) env.firmware.set_pool(p, 0);
      env.firmware.set_refill_pool(2000);
      env.firmware.set_dram(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.firmware.set_spill_global(1'b1);
      foreach (queues[i]) env.firmware.set_spill(queues[i], 1'b1, 320, 100, 300, 4);
      env.dram.expect_idle = 0;
      env.dram.errors_expected = 1;
      env.dram.latency = 600;
      env.dram.latency_jitter = 600;
      env.dram.write_latency = 5;
      env.dram.write_latency_jitter = 10;
      env.firmware.commit();
      env.dram.set_region(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.counters.migration = 1;
      spill_queues = queues;
      errors_injected = 1;
    endtask

    function void active_queues(ref int active[$]);
      active = blockers;
      active.push_back(candidates[phase%candidates.size()]);
      if (candidates.size() > 1) active.push_back(candidates[(phase+1)%candidates.size()]);
    endfunction

    // each round, jumbo and short packets to every active queue, in random
    // order and back to back
    task automatic send_rounds();
      for (int r = 0; r < rounds; r++) begin
        sht_packet round[$];
        int active[$];
        int each;
        env.wait_until(traffic_start + longint'(r) * ROUND_CYCLES);
        active_queues(active);
        each = (PACKETS_PER_ROUND + active.size() - 1) / active.size();
        foreach (active[i])
        for (int j = 0; j < each; j++) begin
          round.push_back(packet_to(active[i], 9216, 9216));
          round.push_back(packet_to(active[i], 64, 256));
        end
        round.shuffle();
        foreach (round[i]) env.send(round[i]);
      end
    endtask

    task automatic wait_refilled(int wanted[$], string where);
      longint start = cycle;
      int reads[$];
      bit all_read = 0;
      foreach (wanted[i]) reads.push_back(env.dram.refill_reads_of[wanted[i]]);
      while (!all_read && cycle - start < WARM_WAIT) begin
        env.wait_cycles(100);
        all_read = 1;
        foreach (wanted[i]) if (env.dram.refill_reads_of[wanted[i]] == reads[i]) all_read = 0;
      end
      tb_check(all_read, $sformatf(
               "%s: not every queue refilled from DRAM within %0d cycles", where, WARM_WAIT));
    endtask

    // one failing write response of each queue of the chain, each the next
    // aimable response after the one before
    task automatic fail_writes(int index, int chain[$]);
      int first = env.dram.window_cycle.size();
      int abandoned = env.dram.abandoned_segments;
      longint armed = cycle;
      longint failed;
      bit [31:0] value;
      string line;
      if (b_first) begin
        env.dram.fail_header_queue = chain[1];
        env.dram.fail_header_block = -1;
        env.dram.fail_header = 2;
        while (env.dram.fail_header > 0 && cycle - armed < EVENT_WAIT) @(negedge env.ctl.clk);
        tb_check(env.dram.fail_header == 0, $sformatf(
                 "event %0d: no header of queue %0d read and read once more within %0d cycles",
                 index,
                 chain[1],
                 EVENT_WAIT
                 ));
        env.dram.fail_header = 0;
        env.dram.fail_header_queue = -1;
        $display("event %0d: header of block %0d of queue %0d failed, read once more at cycle %0d",
                 index, env.dram.fail_header_block, chain[1], cycle);
      end
      armed = cycle;
      env.dram.fail_queue_next = chain[1:$];
      env.dram.fail_queue = chain[0];
      env.dram.fail_queue_writes = 1;
      while (env.dram.window_cycle.size() < first + chain.size() && cycle - armed < EVENT_WAIT)
        @(negedge env.ctl.clk);
      env.dram.fail_queue_writes = 0;
      env.dram.fail_queue_next.delete();
      env.dram.fail_queue = -1;
      if (env.dram.window_cycle.size() < first + chain.size()) begin
        tb_error($sformatf(
                 "event %0d: %0d of %0d failing write responses given within %0d cycles",
                 index,
                 env.dram.window_cycle.size() - first,
                 chain.size(),
                 EVENT_WAIT
                 ));
        return;
      end
      failed = env.dram.window_cycle[first];
      event_failures.push_back(int'(failed));
      line = $sformatf("event %0d: write responses failed at cycle", index);
      for (int i = first; i < env.dram.window_cycle.size(); i++)
        line = {
          line,
          $sformatf(
              " %0d (queue %0d)",
              env.dram.window_cycle[i],
              env.dram.writer_of(
                  env.dram.window_block[i]
              )
          )
        };
      $display("%s", line);

      do begin
        env.apb.read(REG_IRQ_STATUS, value);
      end while (!value[IRQ_DRAM_LOST] && cycle - failed < LOST_WAIT);
      tb_check(value[IRQ_DRAM_LOST], $sformatf(
               "event %0d: IRQ_STATUS.DRAM_LOST not set %0d cycles after the failing response",
               index,
               cycle - failed
               ));
      env.apb.write(REG_IRQ_STATUS,
                    32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR) | 32'(1 << IRQ_RRESP_ERR));
      if ($test$plusargs("EVENT_TRACE")) trace_event(index, cycle + 5000);
      else env.wait_cycles(2000);
      tb_check(
          env.dram.abandoned_segments - abandoned >= chain.size() &&
                   env.dram.abandoned_segments - abandoned <= chain.size() + b_first,
          $sformatf(
          "event %0d: %0d segments abandoned after %0d failing write responses%s",
          index,
          env.dram.abandoned_segments - abandoned,
          chain.size(),
          b_first ? " and a header that failed twice" : ""
          ));
    endtask

    // +EVENT_TRACE: DRAM_LOST rises and the queues' state changes after an
    // event, polled over APB, which moves the decision slots
    task automatic trace_event(int index, longint stop);
      int last_state[$];
      bit [31:0] value;
      foreach (queues[i]) last_state.push_back(-1);
      while (cycle < stop) begin
        env.apb.read(REG_IRQ_STATUS, value);
        if (value[IRQ_DRAM_LOST]) begin
          $display("event %0d trace: DRAM_LOST by cycle %0d", index, cycle);
          env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST));
        end
        foreach (queues[i]) begin
          int state;
          int in_dram;
          read_state(queues[i], state, in_dram);
          if (state != last_state[i])
            $display(
                "event %0d trace: queue %0d in state %0d by cycle %0d, %0d cells in DRAM",
                index,
                queues[i],
                state,
                cycle,
                in_dram
            );
          last_state[i] = state;
        end
      end
    endtask

    task automatic run_events();
      int active[$];
      longint next_event;
      active_queues(active);
      wait_refilled(active, "before the first event");
      $display("cycle %0d: every queue has been refilled from DRAM", cycle);
      next_event = cycle;
      for (int i = 0; i < events; i++) begin
        int chain[$];
        if (next_event + EVENT_ROOM > traffic_start + longint'(rounds) * ROUND_CYCLES) begin
          tb_error($sformatf(
                   "event %0d of %0d does not fit: it would be armed at cycle %0d, less than %0d cycles before the traffic ends",
                   i,
                   events,
                   next_event,
                   EVENT_ROOM
                   ));
          break;
        end
        env.wait_until(next_event);
        if (candidates.size() > 1 && i > 0) begin
          chain = {candidates[i%candidates.size()]};
          wait_refilled(chain, $sformatf("before event %0d", i));
        end
        chain = {candidates[i%candidates.size()]};
        foreach (blockers[j]) chain.push_back(blockers[j]);
        fail_writes(i, chain);
        phase = i + 1;
        next_event = (event_failures.size() > 0 ? event_failures[$] : cycle) + spacing;
      end
    endtask

    // every queue NORMAL with nothing in DRAM within the budget
    task automatic wait_drained(longint traffic_end);
      int reads_seen[$];
      longint read_at[$];
      bit all_drained = 0;
      foreach (queues[i]) begin
        reads_seen.push_back(env.dram.refill_reads_of[queues[i]]);
        read_at.push_back(-1);
      end
      while (!all_drained && cycle - traffic_end < DRAIN_BUDGET) begin
        env.wait_cycles(DRAIN_POLL);
        all_drained = 1;
        foreach (queues[i]) begin
          int state;
          int in_dram;
          if (env.dram.refill_reads_of[queues[i]] != reads_seen[i]) begin
            reads_seen[i] = env.dram.refill_reads_of[queues[i]];
            read_at[i] = cycle;
          end
          read_state(queues[i], state, in_dram);
          if (state != 0 || in_dram != 0) all_drained = 0;
        end
      end
      foreach (queues[i]) begin
        int state;
        int in_dram;
        read_state(queues[i], state, in_dram);
        tb_check(state == 0 && in_dram == 0, $sformatf(
                 "queue %0d in state %0d with QSTAT_DRAM %0d at cycle %0d, %0d cycles after the traffic ended at cycle %0d, NORMAL with 0 expected; its last refill read was presented %s",
                 queues[i],
                 state,
                 in_dram,
                 cycle,
                 cycle - traffic_end,
                 traffic_end,
                 read_at[i] < 0 ? "before the traffic ended" : $sformatf(
                     "by cycle %0d", read_at[i]
                 )
                 ));
      end
      $display("drain: every queue NORMAL and empty by cycle %0d: %0b", cycle, all_drained);
    endtask

    virtual task body();
      longint traffic_end;
      bit [31:0] value;
      configure();
      traffic_start = cycle + 16;
      fork
        send_rounds();
        run_events();
      join
      while (env.ingress.pending() > 0) @(negedge env.ctl.clk);
      traffic_end = cycle;
      $display("cycle %0d: traffic ended, %0d events, %0d segments abandoned", traffic_end,
               event_failures.size(), env.dram.abandoned_segments);

      wait_drained(traffic_end);
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      check_blocks_read();
      env.apb.read(REG_BRESP_ERR_CNT, value);
      tb_check(value == env.dram.write_errors, $sformatf(
               "BRESP_ERR_CNT %0d after %0d failing write responses", value, env.dram.write_errors
               ));
      finish_migration();
      expect_spill("restart after abandon");
    endtask
  endclass

  // Write responses of eight spilling queues fail together, so that their
  // abandons overlap. In each round the next write response of a block of
  // every queue is taken from the slave's response queue as soon as the
  // block's queue is known, set failing and held, until every queue has one
  // held. The traffic then stops, and when each queue reads SPILLING and has
  // refill reads in flight and landed cells, the held responses are released
  // within a few cycles of each other. Otherwise they return OKAY and the
  // round is tried again. With no traffic an abandoned queue stays NORMAL, so
  // polls of QSTAT_STATE show when each abandon has ended.
  class test_abandon_burst extends sht_mig_test;
    localparam int QUEUE_COUNT = 8;
    localparam real OFFERED_GBPS = 80.0;
    localparam longint HELD = 64'h7FFF_FFFF_FFFF_FFFF;
    localparam int RELEASE_SPREAD = 8;
    localparam int WINDOW = 300;
    localparam int WARM_BLOCKS = 3;
    localparam int WARM_WAIT = 60_000;
    localparam int WARM_POLL = 100;
    localparam int SMOOTH_CYCLES = 2000;
    localparam int COLLECT_WAIT = 4000;
    localparam int QUIET_CYCLES = 50;
    localparam int READ_WAIT = 6000;
    localparam int READ_POLL = 4;
    localparam int FAIL_WAIT = 2000;
    localparam int ABANDON_WAIT = 40_000;
    localparam int DRAIN_BUDGET = 300_000;
    localparam int DRAIN_POLL = 1000;
    localparam int ATTEMPTS = 8;
    int queues[$];
    int rounds = 3;
    int failing = QUEUE_COUNT;
    bit feeding;
    bit smooth;
    int turn;
    bit jumbo[QUEUE_COUNT];
    sht_packet fed[$];

    // the slave's view of each queue's refill
    int view_reads[QUEUE_COUNT];
    int view_unread[QUEUE_COUNT];
    int view_landed[QUEUE_COUNT];
    bit view_refilled[QUEUE_COUNT];

    // the round's held response of each queue and what followed it
    int held_block[QUEUE_COUNT];
    int held_id[QUEUE_COUNT];
    longint held_since[QUEUE_COUNT];
    int reads_at_release[QUEUE_COUNT];
    int landed_at_release[QUEUE_COUNT];
    longint failed_at[QUEUE_COUNT];
    int reads_at_failure[QUEUE_COUNT];
    longint normal_at[QUEUE_COUNT];
    longint done_at[QUEUE_COUNT];

    // results over the rounds
    int failed_per_round[$];
    int windows[$];
    int retries;
    int most_outstanding;
    longint bresp_counted;

    // queues 0 to 3 of class 0 of the 25 Gb/s ports 2 and 3
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 2_000_000;
      void'($value$plusargs("ROUNDS=%d", rounds));
      void'($value$plusargs("FAILING=%d", failing));
      if (failing < 1 || failing > QUEUE_COUNT) failing = QUEUE_COUNT;
      for (int i = 0; i < QUEUE_COUNT; i++) queues.push_back((2 + i / 4) * 64 + i % 4);
    endfunction

    task automatic configure();
      env.firmware.standard_setup(30000);
      for (int p = 1; p < 4; p++) env.firmware.set_pool(p, 0);
      env.firmware.set_refill_pool(2000);
      env.firmware.set_dram(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.firmware.set_spill_global(1'b1);
      foreach (queues[i]) env.firmware.set_spill(queues[i], 1'b1, 320, 100, 300, 4);
      env.dram.expect_idle = 0;
      env.dram.errors_expected = 1;
      env.dram.latency = 600;
      env.dram.latency_jitter = 600;
      env.dram.write_latency = 5;
      env.dram.write_latency_jitter = 10;
      env.firmware.commit();
      env.dram.set_region(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.counters.migration = 1;
      spill_queues = queues;
      errors_injected = 1;
    endtask

    function int queue_index(int q);
      foreach (queues[i]) if (queues[i] == q) return i;
      return -1;
    endfunction

    // to the queues in turn, each taking 9,216-byte and short packets by
    // turns, or only short packets
    function sht_packet next_packet();
      turn = (turn + 1) % QUEUE_COUNT;
      jumbo[turn] = !jumbo[turn];
      if (jumbo[turn] && !smooth) return packet_to(queues[turn], 9216, 9216);
      return packet_to(queues[turn], 64, 256);
    endfunction

    task automatic feed();
      real tokens = 0.0;
      sht_packet next = next_packet();
      while (feeding) begin
        @(negedge env.ctl.clk);
        tokens += bytes_per_cycle(OFFERED_GBPS);
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          fed.push_back(next);
          env.send(next);
          next = next_packet();
        end
      end
    endtask

    task automatic start_feed();
      if (feeding) return;
      feeding = 1;
      fork
        feed();
      join_none
    endtask

    task automatic stop_feed();
      feeding = 0;
      while (env.ingress.pending() > 0) @(negedge env.ctl.clk);
      env.wait_cycles(QUIET_CYCLES);
    endtask

    function int live_queue(int b);
      if (!env.dram.block_of.exists(b) || !env.dram.block_of[b].decoded ||
          env.dram.block_of[b].abandoned)
        return -1;
      return queue_index(env.dram.block_of[b].qid);
    endfunction

    // Per queue, from the slave: refill reads of blocks of its live segment in
    // flight, blocks of the segment not yet read whole and whether any has
    // been read. With cells set, also the landed cells that refill must still
    // hold: those of packets with a cell still to land, and those of bursts
    // after the oldest read in flight, because refill reads a segment in order
    // and commits in issue order.
    function void refill_views(bit cells);
      longint oldest[QUEUE_COUNT];
      int oldest_part[QUEUE_COUNT];
      bit waiting[int];
      foreach (queues[i]) begin
        view_reads[i] = 0;
        view_unread[i] = 0;
        view_landed[i] = 0;
        view_refilled[i] = 0;
        oldest[i] = HELD;
        oldest_part[i] = 0;
      end
      foreach (env.dram.r_queue[k]) begin
        int b = env.dram.r_queue[k].block;
        int part = env.dram.r_queue[k].part;
        int i;
        if (env.dram.r_queue[k].id >= 64) continue;
        i = live_queue(b);
        if (i < 0) continue;
        view_reads[i]++;
        if (env.dram.block_of[b].started < oldest[i] ||
            (env.dram.block_of[b].started == oldest[i] && part < oldest_part[i])) begin
          oldest[i] = env.dram.block_of[b].started;
          oldest_part[i] = part;
        end
      end
      foreach (env.dram.block_of[b]) begin
        int i = live_queue(b);
        if (i < 0) continue;
        if (env.dram.block_of[b].landed_parts != 4'hF) view_unread[i]++;
        if (env.dram.block_of[b].landed_parts != 4'h0) view_refilled[i] = 1;
        if (cells)
          for (int s = 1; s <= env.dram.block_of[b].count && s < 32; s++)
          if (!env.dram.block_of[b].landed_parts[s/8] && env.dram.block_of[b].slot_id[s] >= 0)
            waiting[env.dram.block_of[b].slot_id[s]] = 1;
      end
      if (!cells) return;
      foreach (env.dram.block_of[b]) begin
        int i = live_queue(b);
        if (i < 0 || env.dram.block_of[b].landed_parts == 4'h0) continue;
        for (int s = 1; s <= env.dram.block_of[b].count && s < 32; s++) begin
          bit after = env.dram.block_of[b].started > oldest[i] ||
              (env.dram.block_of[b].started == oldest[i] && s / 8 > oldest_part[i]);
          if (env.dram.block_of[b].landed_parts[s/8] &&
              (after || waiting.exists(env.dram.block_of[b].slot_id[s])))
            view_landed[i]++;
        end
      end
    endfunction

    // every queue refills its present segment, with blocks to spare
    task automatic wait_warm(string where, output bit warm);
      longint start = cycle;
      warm = 0;
      while (!warm && cycle - start < WARM_WAIT) begin
        env.wait_cycles(WARM_POLL);
        refill_views(1'b0);
        warm = 1;
        foreach (queues[i]) if (!view_refilled[i] || view_unread[i] < WARM_BLOCKS) warm = 0;
      end
      if (!warm) begin
        string line = "";
        foreach (queues[i])
          line = {line, $sformatf(" %0d (%0d blocks, %0sread)", queues[i], view_unread[i],
                                  view_refilled[i] ? "" : "none ")};
        tb_error($sformatf(
                 "%s: not every queue refilled with %0d blocks to spare within %0d cycles:%s",
                 where, WARM_BLOCKS, WARM_WAIT, line));
      end
    endtask

    // Marks the next write response of each queue still without one failing
    // and holds it. The response the slave has picked in this cycle is left
    // alone, because its BRESP is already driven.
    function int capture();
      int caught = 0;
      foreach (env.dram.b_queue[k]) begin
        int b = env.dram.b_queue[k].block;
        int i;
        if (k == env.dram.b_current || env.dram.b_queue[k].id >= 32 ||
            env.dram.b_queue[k].resp != 2'b00 || b < 0 || !env.dram.block_of.exists(b) ||
            env.dram.block_of[b].failed || env.dram.block_of[b].abandoned)
          continue;
        i = queue_index(env.dram.writer_of(b));
        if (i < 0 || i >= failing || held_block[i] >= 0) continue;
        env.dram.b_queue[k].resp = 2'b10;
        env.dram.b_queue[k].ready_at = HELD;
        held_block[i] = b;
        held_id[i] = env.dram.b_queue[k].id;
        held_since[i] = cycle;
        caught++;
      end
      return caught;
    endfunction

    function void release_held(bit fail);
      foreach (env.dram.b_queue[k])
      foreach (held_block[i])
      if (held_block[i] >= 0 && env.dram.b_queue[k].id == held_id[i] &&
          env.dram.b_queue[k].ready_at == HELD) begin
        if (!fail) env.dram.b_queue[k].resp = 2'b00;
        env.dram.b_queue[k].ready_at = cycle + $urandom_range(RELEASE_SPREAD);
      end
    endfunction

    // One attempt. Short packets to the queues in turn keep each T below two
    // blocks, so a spill turn writes one block and the queues take turns. At
    // most eight blocks are in flight, so the eight blocks from the first held
    // one on must be of eight queues.
    task automatic arm(int round, int attempt, output bit armed);
      longint start;
      longint stopped;
      int covered = 0;
      int bursts;
      int states[QUEUE_COUNT];
      bit spilling = 1;
      bit ready = 0;
      bit warm;
      string line = "";
      string why = "";
      armed = 0;
      foreach (held_block[i]) begin
        held_block[i] = -1;
        held_id[i] = -1;
        failed_at[i] = -1;
        normal_at[i] = -1;
        done_at[i] = -1;
        states[i] = -1;
        reads_at_release[i] = 0;
        landed_at_release[i] = 0;
      end
      smooth = 0;
      start_feed();
      wait_warm($sformatf("round %0d attempt %0d", round, attempt), warm);
      if (!warm) return;
      smooth = 1;
      env.wait_cycles(SMOOTH_CYCLES);

      start = cycle;
      bursts = env.dram.write_bursts;
      while (covered < failing && cycle - start < COLLECT_WAIT) begin
        @(negedge env.ctl.clk);
        covered += capture();
      end
      bursts = env.dram.write_bursts - bursts;
      stop_feed();
      stopped = cycle;

      // with no arrivals a SPILLING queue with blocks in DRAM stays so
      if (covered == failing) begin
        for (int i = 0; i < failing; i++) begin
          int in_dram;
          read_state(queues[i], states[i], in_dram);
          if (states[i] != 1) spilling = 0;
        end
        if (!spilling) why = ", a queue not SPILLING";
      end else why = $sformatf(", %0d of %0d queues held", covered, failing);

      // released in the first poll that finds reads in flight and landed cells on every queue
      if (why == "") begin
        env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR));
        while (!ready && cycle - stopped < READ_WAIT) begin
          env.wait_cycles(READ_POLL);
          refill_views(1'b0);
          ready = 1;
          for (int i = 0; i < failing; i++) if (view_reads[i] == 0) ready = 0;
          if (!ready) continue;
          refill_views(1'b1);
          for (int i = 0; i < failing; i++) if (view_landed[i] == 0) ready = 0;
        end
        if (!ready)
          why = $sformatf(", not every queue with reads in flight and landed cells within %0d cycles",
                          READ_WAIT);
      end
      armed = why == "";
      if (!armed) refill_views(1'b1);
      foreach (queues[i]) begin
        reads_at_release[i] = view_reads[i];
        landed_at_release[i] = view_landed[i];
        line = {line, $sformatf(" | %0d: %s, state %0d, %0d reads, %0d landed cells", queues[i],
                                held_block[i] < 0 ? "none held" : $sformatf(
                                    "block %0d held from %0d", held_block[i], held_since[i]),
                                states[i], view_reads[i], view_landed[i])};
      end
      $display("round %0d attempt %0d: held from cycle %0d (%0d write bursts meanwhile), traffic stopped at %0d, released %s at %0d%s%s",
               round, attempt, start, bursts, stopped, armed ? "failing" : "OKAY", cycle, why, line);
      release_held(armed);
    endtask

    task automatic wait_failures(int round, output bit all_failed);
      longint start = cycle;
      do begin
        @(negedge env.ctl.clk);
        all_failed = 1;
        for (int i = 0; i < failing; i++) begin
          if (failed_at[i] < 0 && env.dram.block_of[held_block[i]].failed) begin
            failed_at[i] = env.dram.block_of[held_block[i]].failed_at;
            reads_at_failure[i] = env.dram.reads_in_flight(queues[i]);
          end
          if (failed_at[i] < 0) all_failed = 0;
        end
      end while (!all_failed && cycle - start < FAIL_WAIT);
      if (!all_failed)
        tb_error($sformatf("round %0d: held write responses not all taken within %0d cycles",
                           round, FAIL_WAIT));
    endtask

    // An abandon has ended once its queue reads NORMAL with QSTAT_DRAM 0.
    // Every queue whose abandon has not been seen to end is polled.
    task automatic poll_abandons(longint first_failure);
      int open = failing;
      while (open > 0 && cycle - first_failure < ABANDON_WAIT) begin
        int still = 0;
        for (int i = 0; i < failing; i++) begin
          int state;
          int in_dram;
          if (done_at[i] >= 0) continue;
          read_state(queues[i], state, in_dram);
          if (state == 0 && normal_at[i] < 0) normal_at[i] = cycle;
          if (state == 0 && in_dram == 0) done_at[i] = cycle;
          else still++;
        end
        if (still > most_outstanding) most_outstanding = still;
        open = still;
      end
    endtask

    task automatic run_round(int round);
      bit armed = 0;
      bit all_failed;
      longint first_failure = HELD;
      longint last_failure = 0;
      int abandoned = env.dram.abandoned_segments;
      int failed = 0;
      bit [31:0] value;
      string line = "";

      for (int attempt = 0; attempt < ATTEMPTS && !armed; attempt++) begin
        if (attempt > 0) retries++;
        arm(round, attempt, armed);
        if (error_count > 0) return;
      end
      if (!armed) begin
        tb_error($sformatf(
                 "round %0d: case not reached in %0d attempts (a held write response of each of the %0d queues, each SPILLING with refill reads in flight and landed cells at the release)",
                 round, ATTEMPTS, failing));
        return;
      end

      wait_failures(round, all_failed);
      foreach (failed_at[i])
      if (failed_at[i] >= 0) begin
        failed++;
        if (failed_at[i] < first_failure) first_failure = failed_at[i];
        if (failed_at[i] > last_failure) last_failure = failed_at[i];
      end
      failed_per_round.push_back(failed);
      if (!all_failed) return;
      windows.push_back(int'(last_failure - first_failure));
      tb_check(last_failure - first_failure <= WINDOW, $sformatf(
               "round %0d: failing responses spread over cycles %0d to %0d, more than %0d",
               round, first_failure, last_failure, WINDOW));

      poll_abandons(first_failure);
      for (int i = 0; i < failing; i++) begin
        int state;
        int in_dram;
        string normal = normal_at[i] < 0 ? "never NORMAL" : $sformatf(
            "NORMAL by %0d (+%0d)", normal_at[i], normal_at[i] - failed_at[i]);
        if (done_at[i] >= 0) begin
          line = {line, $sformatf(" | %0d: block %0d at %0d with %0d reads in flight, %s, QSTAT_DRAM 0 by %0d (+%0d)",
                                  queues[i], held_block[i], failed_at[i], reads_at_failure[i],
                                  normal, done_at[i], done_at[i] - failed_at[i])};
          continue;
        end
        read_state(queues[i], state, in_dram);
        line = {line, $sformatf(" | %0d: block %0d at %0d with %0d reads in flight, %s, QSTAT_DRAM %0d at %0d",
                                queues[i], held_block[i], failed_at[i], reads_at_failure[i],
                                normal, in_dram, cycle)};
        tb_error($sformatf(
                 "round %0d: queue %0d in state %0d with QSTAT_DRAM %0d at cycle %0d (%s), %0d cycles after its write response failed at cycle %0d with %0d refill reads in flight and %0d landed cells; with no traffic its abandon must leave it NORMAL with QSTAT_DRAM 0",
                 round, queues[i], state, in_dram, cycle, normal, cycle - failed_at[i],
                 failed_at[i], reads_at_failure[i], landed_at_release[i]));
      end
      $display("round %0d: %0d write responses failed from cycle %0d to %0d%s", round, failed,
               first_failure, last_failure, line);

      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_DRAM_LOST], $sformatf(
               "round %0d: IRQ_STATUS.DRAM_LOST not set after %0d abandons", round, failed));
      // STATUS.DRAM_LOST clears once every DQ_q is 0
      if (error_count == 0 && failing == QUEUE_COUNT) begin
        env.apb.read(REG_STATUS, value);
        tb_check(!value[2], $sformatf(
                 "round %0d: STATUS.DRAM_LOST still set with every queue NORMAL and QSTAT_DRAM 0",
                 round));
      end
      tb_check(env.dram.abandoned_segments - abandoned == failing, $sformatf(
               "round %0d: %0d segments abandoned after %0d failing write responses", round,
               env.dram.abandoned_segments - abandoned, failed));
      env.apb.read(REG_BRESP_ERR_CNT, value);
      bresp_counted += value;
      tb_check(bresp_counted == env.dram.write_errors, $sformatf(
               "round %0d: BRESP_ERR_CNT counted %0d failed bursts, %0d failed", round,
               bresp_counted, env.dram.write_errors));
    endtask

    // every packet that never left is counted in its queue's STATS_DROPS
    task automatic check_drops();
      int missing[1024];
      bit [31:0] value;
      foreach (fed[i]) if (!env.ledger.received.exists(fed[i].id)) missing[fed[i].qid]++;
      foreach (queues[i]) begin
        env.apb.read(REG_STATS + 20'(32 * queues[i] + 16), value);
        tb_check(value == missing[queues[i]], $sformatf(
                 "STATS_DROPS[%0d] is %0d, %0d packets of the queue never left", queues[i], value,
                 missing[queues[i]]));
      end
    endtask

    task automatic drain(longint traffic_end, output longint drained_at);
      bit drained = 0;
      drained_at = -1;
      while (!drained && cycle - traffic_end < DRAIN_BUDGET) begin
        env.wait_cycles(DRAIN_POLL);
        drained = 1;
        foreach (queues[i]) begin
          int state;
          int in_dram;
          read_state(queues[i], state, in_dram);
          if (state != 0 || in_dram != 0) drained = 0;
        end
      end
      if (drained) drained_at = cycle;
      foreach (queues[i]) begin
        int state;
        int in_dram;
        read_state(queues[i], state, in_dram);
        tb_check(state == 0 && in_dram == 0, $sformatf(
                 "queue %0d in state %0d with QSTAT_DRAM %0d at cycle %0d, %0d cycles after the traffic ended, NORMAL with 0 expected",
                 queues[i], state, in_dram, cycle, cycle - traffic_end));
      end
    endtask

    virtual task body();
      longint traffic_end;
      longint drained_at;
      bit warm;
      bit [31:0] value;
      string counts = "";
      string spans = "";
      configure();
      fork
        trace_migration(queues, timeout);
      join_none
      for (int round = 0; round < rounds; round++) begin
        run_round(round);
        if (error_count > 0) break;
      end

      // the queues spill again after the last round and then drain
      if (error_count == 0) begin
        smooth = 0;
        start_feed();
        wait_warm("after the last round", warm);
      end
      stop_feed();
      traffic_end = cycle;
      drain(traffic_end, drained_at);
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      check_blocks_read();
      env.apb.read(REG_BRESP_ERR_CNT, value);
      bresp_counted += value;
      tb_check(bresp_counted == env.dram.write_errors, $sformatf(
               "BRESP_ERR_CNT counted %0d failed bursts, %0d failed", bresp_counted,
               env.dram.write_errors));
      check_drops();
      finish_migration();
      expect_spill("eight abandons at once");

      foreach (failed_per_round[i]) counts = {counts, $sformatf(" %0d", failed_per_round[i])};
      foreach (windows[i]) spans = {spans, $sformatf(" %0d", windows[i])};
      $display(
          "abandon_burst: %0d rounds of %0d, queues failed per round%s, failure windows%s cycles, %0d retries, %0d abandons seen, at most %0d outstanding at once, drained %s",
          failed_per_round.size(), rounds, counts, spans, retries, env.dram.abandoned_segments,
          most_outstanding, drained_at < 0 ? "never" : $sformatf(
              "by cycle %0d (%0d after the traffic ended)", drained_at, drained_at - traffic_end));
    endtask
  endclass

  // Write responses of spilling queues fail after the turn that wrote their
  // block has ended. Six lossy queues on ports 0 to 2 take 110 Gb/s of 64 to
  // 256-byte packets against 75 Gb/s of egress, so that the spill engine runs
  // one-block turns of every queue and is idle between them. In each
  // injection the response of a fully written block of the next queue in
  // turn (L) is held failing and released a swept 0 to 31 cycles after a
  // trigger: the next first burst of a block, which the engine issues as a
  // turn ends, or the last beat of a 9,216-byte packet to another spilling
  // queue, whose enqueue gives that queue a block's worth in T and so a
  // grant. Only L may lose packets or count them in STATS_DROPS, and every
  // packet lost must belong to a segment with a failing response of its own.
  class test_bresp_after_turn extends sht_mig_test;
    localparam int QUEUE_COUNT = 6;
    localparam real OFFERED_GBPS = 110.0;
    localparam longint HELD = 64'h7FFF_FFFF_FFFF_FFFF;
    localparam int OFFSET_SPAN = 32;
    localparam int WARM_CYCLES = 20000;
    localparam int AIM_WAIT = 4000;
    localparam int TRIGGER_WAIT = 400;
    localparam int FAIL_WAIT = 2000;
    localparam int ABANDON_WAIT = 20000;
    localparam int COUNT_WAIT = 300;
    localparam int GAP_MIN = 600;
    localparam int GAP_MAX = 1800;
    localparam int JUMBO_WAIT = 2000;
    localparam int DRAIN_BUDGET = 600_000;
    localparam int DRAIN_POLL = 1000;
    localparam int MIN_FAILURES = 20;
    int write_latencies[$] = '{8, 40, 120, 260};
    int queues[$];
    int failures = 48;
    bit feeding;
    sht_packet fed[$];

    // first bursts of blocks as presented on AW
    longint first_burst_cycle[$];
    int first_burst_block[$];

    // one row per injected failure
    int failed_queue[$];
    longint failed_cycle[$];
    int failed_offset[$];
    longint burst_before[$];
    longint burst_after[$];
    int burst_after_queue[$];
    int drops_of_failed[$];
    int after_jumbo;
    longint abandons_of[int][$];
    bit [31:0] drops_seen[int];
    int not_reached;

    // queues 0 and 1 of class 0 of ports 0 to 2
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 2_500_000;
      void'($value$plusargs("FAILURES=%d", failures));
      for (int i = 0; i < QUEUE_COUNT; i++) queues.push_back((i / 2) * 64 + i % 2);
      lossy_prios = '{0};
    endfunction

    task automatic configure();
      setup_spill(queues, 320, 100, 300, DRAM_REGION_BLOCKS, 2000);
      env.dram.errors_expected = 1;
      env.dram.latency = 300;
      env.dram.latency_jitter = 300;
      env.dram.write_latency = write_latencies[0];
      env.dram.write_latency_jitter = 16;
      errors_injected = 1;
      foreach (queues[i]) begin
        drops_seen[queues[i]] = 0;
        abandons_of[queues[i]] = {};
      end
    endtask

    function sht_packet next_packet();
      int length = 64 * $urandom_range(4, 1);
      return packet_to(queues[$urandom_range(QUEUE_COUNT - 1)], length, length);
    endfunction

    task automatic feed();
      real tokens = 0.0;
      sht_packet next = next_packet();
      while (feeding) begin
        @(negedge env.ctl.clk);
        tokens += bytes_per_cycle(OFFERED_GBPS);
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          fed.push_back(next);
          env.send(next);
          next = next_packet();
        end
      end
    endtask

    task automatic watch_first_bursts();
      bit was_first = 0;
      longint was_addr = -1;
      forever begin
        bit first;
        longint addr;
        @(negedge env.ctl.clk);
        addr = env.dram.vif.awaddr;
        first = env.dram.vif.awvalid === 1'b1 && env.dram.vif.awid < 32 &&
            env.dram.block_index(addr) >= 0 && (addr - env.dram.base) % 2048 == 0;
        if (first && !(was_first && was_addr == addr)) begin
          first_burst_cycle.push_back(cycle);
          first_burst_block.push_back(env.dram.block_index(addr));
        end
        was_first = first;
        was_addr  = addr;
      end
    endtask

    function int queue_index(int q);
      foreach (queues[i]) if (queues[i] == q) return i;
      return -1;
    endfunction

    // the queue of the block whose first burst was presented at the given cycle
    function int first_burst_queue(int index);
      int b = first_burst_block[index];
      if (!env.dram.block_of.exists(b)) return -1;
      if (env.dram.block_of[b].started > first_burst_cycle[index] + 2 ||
          env.dram.block_of[b].started < first_burst_cycle[index] - 2)
        return -1;
      return env.dram.writer_of(b);
    endfunction

    // A response of a block of q whose four bursts have been written, not yet
    // offered; with q negative, of any queue of the set.
    function int capture(int q, output int block, output int id);
      block = -1;
      id = -1;
      foreach (env.dram.b_queue[k]) begin
        int b = env.dram.b_queue[k].block;
        int writer;
        if (k == env.dram.b_current || env.dram.b_queue[k].id >= 32 ||
            env.dram.b_queue[k].resp != 2'b00 || env.dram.b_queue[k].ready_at == HELD || b < 0 ||
            !env.dram.block_of.exists(b) || env.dram.block_of[b].parts_written < 4 ||
            !env.dram.block_of[b].decoded || env.dram.block_of[b].failed ||
            env.dram.block_of[b].abandoned)
          continue;
        writer = env.dram.writer_of(b);
        if (queue_index(writer) < 0 || (q >= 0 && writer != q)) continue;
        env.dram.b_queue[k].resp = 2'b10;
        env.dram.b_queue[k].ready_at = HELD;
        block = b;
        id = env.dram.b_queue[k].id;
        return writer;
      end
      return -1;
    endfunction

    function void release_held(int id, longint at);
      foreach (env.dram.b_queue[k])
      if (env.dram.b_queue[k].id == id && env.dram.b_queue[k].ready_at == HELD)
        env.dram.b_queue[k].ready_at = at;
    endfunction

    task automatic read_drops(int q, output bit [31:0] value);
      env.apb.read(REG_STATS + 20'(32 * q + 16), value);
    endtask

    task automatic inject(int index);
      int preferred = queues[index % QUEUE_COUNT];
      int offset = (index * 13) % OFFSET_SPAN;
      int victim = -1;
      int block;
      int id;
      int abandoned = env.dram.abandoned_segments;
      int bursts_seen;
      int after;
      longint start = cycle;
      longint failed;
      longint before_cycle = -1;
      bit [31:0] value;
      string line = "";

      while (victim < 0 && cycle - start < AIM_WAIT) begin
        @(negedge env.ctl.clk);
        victim = capture(cycle - start < AIM_WAIT / 2 ? preferred : -1, block, id);
      end
      if (victim < 0) begin
        not_reached++;
        $display("failure %0d: no write response of a written block within %0d cycles", index,
                 AIM_WAIT);
        return;
      end

      // Released a swept offset after the next first burst of a block, or
      // after the last beat of a 9,216-byte packet to another spilling queue,
      // whose enqueue gives that queue a block's worth in T and so asks for
      // a grant.
      if (index % 2 == 0) begin
        bursts_seen = first_burst_cycle.size();
        start = cycle;
        while (first_burst_cycle.size() == bursts_seen && cycle - start < TRIGGER_WAIT)
          @(negedge env.ctl.clk);
        release_held(id, cycle + offset);
      end else begin
        sht_packet jumbo;
        int other = -1;
        for (int i = 1; i < QUEUE_COUNT && other < 0; i++) begin
          int q = queues[(queue_index(victim) + i + index / 2) % QUEUE_COUNT];
          int state;
          int in_dram;
          if (q == victim) continue;
          read_state(q, state, in_dram);
          if (state == 1) other = q;
        end
        if (other < 0) other = queues[(queue_index(victim) + 1) % QUEUE_COUNT];
        jumbo = packet_to(other, 9216, 9216);
        fed.push_back(jumbo);
        env.send(jumbo);
        start = cycle;
        while (jumbo.last_cycle == 0 && cycle - start < JUMBO_WAIT) @(negedge env.ctl.clk);
        release_held(id, (jumbo.last_cycle == 0 ? cycle : jumbo.last_cycle) + offset);
        line = $sformatf(", 9,216 bytes to queue %0d in by %0d", other, jumbo.last_cycle);
        after_jumbo++;
      end
      start = cycle;
      while (!env.dram.block_of[block].failed && cycle - start < FAIL_WAIT) @(negedge env.ctl.clk);
      if (!env.dram.block_of[block].failed) begin
        tb_error($sformatf("failure %0d: held response of block %0d of queue %0d not taken within %0d cycles",
                           index, block, victim, FAIL_WAIT));
        return;
      end
      failed = env.dram.block_of[block].failed_at;
      abandons_of[victim].push_back(failed);

      do begin
        env.apb.read(REG_IRQ_STATUS, value);
      end while (!value[IRQ_DRAM_LOST] && cycle - failed < ABANDON_WAIT);
      tb_check(value[IRQ_DRAM_LOST], $sformatf(
               "failure %0d: IRQ_STATUS.DRAM_LOST not set %0d cycles after the failing response of queue %0d at cycle %0d",
               index, cycle - failed, victim, failed));
      env.wait_cycles(COUNT_WAIT);
      tb_check(env.dram.abandoned_segments == abandoned + 1, $sformatf(
               "failure %0d: %0d segments abandoned after one failing response", index,
               env.dram.abandoned_segments - abandoned));

      // only the failing queue counts drops
      foreach (queues[i]) begin
        int q = queues[i];
        read_drops(q, value);
        if (q == victim) drops_of_failed.push_back(int'(value - drops_seen[q]));
        else
          tb_check(value == drops_seen[q], $sformatf(
                   "failure %0d: STATS_DROPS[%0d] rose from %0d to %0d by cycle %0d after the write response of queue %0d failed at cycle %0d (offset %0d), with no failing response of queue %0d",
                   index, q, drops_seen[q], value, cycle, victim, failed, offset, q));
        drops_seen[q] = value;
      end
      env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR));

      // the nearest first bursts of blocks around the failure
      after = -1;
      foreach (first_burst_cycle[i]) begin
        if (first_burst_cycle[i] <= failed) before_cycle = first_burst_cycle[i];
        else if (after < 0) after = i;
      end
      failed_queue.push_back(victim);
      failed_cycle.push_back(failed);
      failed_offset.push_back(offset);
      burst_before.push_back(before_cycle < 0 ? -1 : failed - before_cycle);
      burst_after.push_back(after < 0 ? -1 : first_burst_cycle[after] - failed);
      burst_after_queue.push_back(after < 0 ? -1 : first_burst_queue(after));
      $display("failure %0d: queue %0d block %0d failed at cycle %0d, offset %0d%s, write latency %0d, block write began %0d cycles before, next at +%0d by queue %0d, %0d drops",
               index, victim, block, failed, offset, line, env.dram.write_latency,
               burst_before[$], burst_after[$], burst_after_queue[$], drops_of_failed[$]);
    endtask

    // Lost packets of a queue, in its order, form runs. Each run needs a
    // failing response of its own queue at or after its last packet's
    // arrival, taken in order, so a run lost without one leaves a later run
    // short of a failure.
    function void check_lost_runs();
      int order[int][$];
      foreach (fed[i]) order[fed[i].qid].push_back(i);
      foreach (queues[j]) begin
        int q = queues[j];
        int used = 0;
        int runs = 0;
        int unmatched = 0;
        int run_start = -1;
        string line = "";
        for (int n = 0; n <= order[q].size(); n++) begin
          bit lost = n < order[q].size() && !env.ledger.received.exists(fed[order[q][n]].id);
          if (lost && run_start < 0) run_start = n;
          if (!lost && run_start >= 0) begin
            sht_packet first = fed[order[q][run_start]];
            sht_packet last = fed[order[q][n-1]];
            runs++;
            while (used < abandons_of[q].size() && abandons_of[q][used] + 2 < last.last_cycle)
              used++;
            line = {line, $sformatf(" | %0d packets in by %0d to %0d: ", n - run_start,
                                    first.last_cycle, last.last_cycle)};
            if (used < abandons_of[q].size()) begin
              line = {line, $sformatf("failure at %0d", abandons_of[q][used])};
              used++;
            end else begin
              line = {line, "none"};
              unmatched++;
            end
            run_start = -1;
          end
        end
        check_count++;
        $display("queue %0d: %0d runs of lost packets, %0d failing responses of its own%s", q,
                 runs, abandons_of[q].size(), line);
        tb_check(unmatched == 0, $sformatf(
                 "queue %0d: %0d of its %0d runs of lost packets have no failing write response of its own to match, with %0d failures",
                 q, unmatched, runs, abandons_of[q].size()));
      end
    endfunction

    function void check_drops(ref bit [31:0] drops[int]);
      int missing[int];
      foreach (queues[i]) missing[queues[i]] = 0;
      foreach (fed[i]) if (!env.ledger.received.exists(fed[i].id)) missing[fed[i].qid]++;
      foreach (queues[i])
        tb_check(drops[queues[i]] == missing[queues[i]], $sformatf(
                 "STATS_DROPS[%0d] is %0d, %0d packets of the queue never left", queues[i],
                 drops[queues[i]], missing[queues[i]]));
    endfunction

    task automatic drain(longint traffic_end);
      bit drained = 0;
      while (!drained && cycle - traffic_end < DRAIN_BUDGET) begin
        env.wait_cycles(DRAIN_POLL);
        drained = 1;
        foreach (queues[i]) begin
          int state;
          int in_dram;
          read_state(queues[i], state, in_dram);
          if (state != 0 || in_dram != 0) drained = 0;
        end
      end
      $display("cycle %0d: %s %0d cycles after the traffic ended", cycle,
               drained ? "every queue drained" : "not drained", cycle - traffic_end);
      tb_check(drained, $sformatf("a queue is not NORMAL with QSTAT_DRAM 0 %0d cycles after the traffic",
                                  DRAIN_BUDGET));
    endtask

    virtual task body();
      int injected;
      int per_queue[int];
      longint traffic_end;
      bit [31:0] value;
      bit [31:0] drops[int];
      string counts = "";
      configure();
      feeding = 1;
      fork
        feed();
        watch_first_bursts();
      join_none
      env.wait_cycles(WARM_CYCLES);
      expect_spill("warm-up");

      for (int index = 0; index < failures; index++) begin
        env.dram.write_latency = write_latencies[index * write_latencies.size() / failures];
        inject(index);
        env.wait_cycles($urandom_range(GAP_MAX, GAP_MIN));
      end
      feeding = 0;
      while (env.ingress.pending() > 0) @(negedge env.ctl.clk);
      traffic_end = cycle;
      drain(traffic_end);
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      check_blocks_read();

      injected = failed_cycle.size();
      tb_check(injected >= MIN_FAILURES, $sformatf(
               "%0d write responses failed after their turn, at least %0d needed (%0d not reached)",
               injected, MIN_FAILURES, not_reached));
      tb_check(env.dram.write_errors == injected, $sformatf(
               "the slave failed %0d write responses, %0d were injected", env.dram.write_errors,
               injected));
      tb_check(env.dram.abandoned_segments == injected, $sformatf(
               "%0d segments abandoned after %0d failing write responses",
               env.dram.abandoned_segments, injected));
      env.apb.read(REG_BRESP_ERR_CNT, value);
      tb_check(value == injected, $sformatf("BRESP_ERR_CNT is %0d after %0d failing responses",
                                            value, injected));
      env.apb.read(REG_RRESP_ERR_CNT, value);
      tb_check(value == 0 && env.dram.read_error_bursts == 0, $sformatf(
               "RRESP_ERR_CNT is %0d with %0d failing reads", value, env.dram.read_error_bursts));
      tb_check(sht_model_stat(STAT_DROPS) == 0, $sformatf(
               "%0d copies dropped at admission, where the setup expects none",
               sht_model_stat(STAT_DROPS)));
      foreach (queues[i]) begin
        read_drops(queues[i], drops[queues[i]]);
        per_queue[queues[i]] = abandons_of[queues[i]].size();
      end
      check_drops(drops);
      check_lost_runs();
      finish_migration();

      foreach (queues[i]) counts = {counts, $sformatf(" %0d", per_queue[queues[i]])};
      $display("bresp_after_turn: %0d write responses failed after their turn (per queue%s), %0d released after a 9,216-byte packet to another queue and the rest after a block's first burst, %0d not reached, %0d packets lost",
               injected, counts, after_jumbo, not_reached,
               sht_model_stat(STAT_LOST));
    endtask
  endclass

  function automatic sht_test create_migration_test(string name, sht_env env);
    test_spill_refill_mixed spill_refill_mixed;
    test_spill_bandwidth spill_bandwidth;
    test_spill_25g_no_gap spill_25g_no_gap;
    test_spill_100g_500ns spill_100g_500ns;
    test_spill_100g_staging spill_100g_staging;
    test_respill_during_refill respill_during_refill;
    test_axi_read_ooo axi_read_ooo;
    test_lossy_to_lossless_commit lossy_to_lossless_commit;
    test_refill_pool_deadlock refill_pool_deadlock;
    test_partial_block_flush partial_block_flush;
    test_bresp_stale_block bresp_stale_block;
    test_header_read_error header_read_error;
    test_header_reread_errors header_reread_errors;
    test_dram_pool_empty dram_pool_empty;
    test_dram_pool_return dram_pool_return;
    test_jumbo_exact_fit_spill jumbo_exact_fit_spill;
    test_ring_errors ring_errors;
    test_reset_mid_spill reset_mid_spill;
    test_reset_pulse_spill reset_pulse_spill;
    test_incast_then_steady incast_then_steady;
    test_header_reread_abandoned header_reread_abandoned;
    test_spill_restart_abandon spill_restart_abandon;
    test_abandon_burst abandon_burst;
    test_bresp_after_turn bresp_after_turn;
    case (name)
      "spill_refill_mixed": begin
        spill_refill_mixed = new(name, env);
        return spill_refill_mixed;
      end
      "spill_bandwidth": begin
        spill_bandwidth = new(name, env);
        return spill_bandwidth;
      end
      "spill_bandwidth_64": begin
        spill_bandwidth = new(name, env, 64, 64);
        return spill_bandwidth;
      end
      "spill_100g_staging": begin
        spill_100g_staging = new(name, env);
        return spill_100g_staging;
      end
      "spill_25g_no_gap": begin
        spill_25g_no_gap = new(name, env);
        return spill_25g_no_gap;
      end
      "spill_100g_500ns": begin
        spill_100g_500ns = new(name, env);
        return spill_100g_500ns;
      end
      "respill_during_refill": begin
        respill_during_refill = new(name, env);
        return respill_during_refill;
      end
      "axi_read_ooo": begin
        axi_read_ooo = new(name, env);
        return axi_read_ooo;
      end
      "lossy_to_lossless_commit": begin
        lossy_to_lossless_commit = new(name, env);
        return lossy_to_lossless_commit;
      end
      "refill_pool_deadlock": begin
        refill_pool_deadlock = new(name, env);
        return refill_pool_deadlock;
      end
      "partial_block_flush": begin
        partial_block_flush = new(name, env);
        return partial_block_flush;
      end
      "bresp_stale_block": begin
        bresp_stale_block = new(name, env);
        return bresp_stale_block;
      end
      "header_reread_errors": begin
        header_reread_errors = new(name, env);
        return header_reread_errors;
      end
      "header_read_error": begin
        header_read_error = new(name, env, 1'b0);
        return header_read_error;
      end
      "header_read_error_mid_spill": begin
        header_read_error = new(name, env, 1'b1);
        return header_read_error;
      end
      "dram_pool_empty": begin
        dram_pool_empty = new(name, env);
        return dram_pool_empty;
      end
      "dram_pool_return": begin
        dram_pool_return = new(name, env);
        return dram_pool_return;
      end
      "ring_errors": begin
        ring_errors = new(name, env);
        return ring_errors;
      end
      "jumbo_exact_fit_spill": begin
        jumbo_exact_fit_spill = new(name, env);
        return jumbo_exact_fit_spill;
      end
      "reset_mid_spill": begin
        reset_mid_spill = new(name, env);
        return reset_mid_spill;
      end
      "reset_pulse_spill": begin
        reset_pulse_spill = new(name, env);
        return reset_pulse_spill;
      end
      "incast_then_steady": begin
        incast_then_steady = new(name, env);
        return incast_then_steady;
      end
      "header_reread_abandoned": begin
        header_reread_abandoned = new(name, env);
        return header_reread_abandoned;
      end
      "spill_restart_abandon": begin
        spill_restart_abandon = new(name, env);
        return spill_restart_abandon;
      end
      "abandon_burst": begin
        abandon_burst = new(name, env);
        return abandon_burst;
      end
      "bresp_after_turn": begin
        bresp_after_turn = new(name, env);
        return bresp_after_turn;
      end
      default: return null;
    endcase
  endfunction

endpackage
