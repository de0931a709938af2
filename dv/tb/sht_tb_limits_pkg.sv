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

package sht_tb_limits_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;
  import sht_tb_mig_pkg::*;
  import sht_tb_sched_pkg::*;

  localparam int REFILL_TAGS = 64;

  // More spilling queues than refill tags. Every queue takes packets of 64 to
  // 256 bytes in rounds, faster than ports 0 to 3 drain them, so each spills
  // and holds written blocks at once. Refill must serve them all. A watchdog
  // ends the run when no refill read is presented for stall_cycles while
  // written blocks wait in DRAM and no read is outstanding.
  // +QUEUES=n, +REFILL_TARGET=n and +PACKETS=n change the queue count, the
  // target and the packets per queue.
  class test_refill_many_queues extends sht_mig_test;
    int queue_count = 120;
    int refill_target = 2;
    int packets_per_queue = 50;
    int stall_cycles = 20000;
    int most_queues_in_dram;
    longint most_at;
    bit stalled;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 2_000_000;
      void'($value$plusargs("QUEUES=%d", queue_count));
      void'($value$plusargs("REFILL_TARGET=%d", refill_target));
      void'($value$plusargs("PACKETS=%d", packets_per_queue));
    endfunction

    // queue k on port k mod 4, spread over the classes and their queues
    function int queue_number(int k);
      int slot = k / 4;
      return (k % 4) * 64 + (slot % 8) * 8 + slot / 8;
    endfunction

    function int refill_reads_seen();
      return env.dram.read_bursts - env.dram.ring_reads;
    endfunction

    // queues with a written block not yet read back
    function int queues_in_dram();
      bit seen[int];
      foreach (env.dram.block_of[b])
      if (env.dram.block_of[b].decoded && env.dram.block_of[b].parts_read < 4 &&
          !env.dram.block_of[b].abandoned && env.dram.block_of[b].qid >= 0)
        seen[env.dram.block_of[b].qid] = 1;
      return seen.num();
    endfunction

    task automatic report_stall(longint since);
      int queues = 0;
      int cells = 0;
      int state;
      int in_dram;
      foreach (spill_queues[i]) begin
        read_state(spill_queues[i], state, in_dram);
        if (state != 0 || in_dram != 0) begin
          queues++;
          cells += in_dram;
        end
      end
      tb_stop($sformatf(
              "refill watchdog: no refill read presented from cycle %0d to %0d with none outstanding, while %0d written blocks of %0d queues wait in DRAM; %0d queues hold %0d cells in DRAM (QSTAT_DRAM) or are not NORMAL, last egress beat at cycle %0d",
              since, cycle, env.dram.blocks_in_use, queues_in_dram(), queues, cells,
              env.egress.last_activity));
    endtask

    task automatic watch_refill();
      int reads = refill_reads_seen();
      longint since = cycle;
      forever begin
        int now_in_dram;
        env.wait_cycles(100);
        now_in_dram = queues_in_dram();
        if (now_in_dram > most_queues_in_dram) begin
          most_queues_in_dram = now_in_dram;
          most_at = cycle;
        end
        if (refill_reads_seen() != reads || env.dram.refill_reads_out > 0 ||
            env.dram.blocks_in_use == 0) begin
          reads = refill_reads_seen();
          since = cycle;
        end else if (cycle - since >= stall_cycles) begin
          stalled = 1;
          report_stall(since);
          return;
        end
      end
    endtask

    virtual task body();
      int queues[$];
      longint spilled;
      tb_check(queue_count > 0 && queue_count <= 252, $sformatf(
               "+QUEUES=%0d outside 1 to 252", queue_count));
      for (int k = 0; k < queue_count; k++) queues.push_back(queue_number(k));

      // pool 0 alone carries the lossy traffic, the others are empty
      env.firmware.standard_setup(30000);
      for (int pool = 1; pool < 4; pool++) env.firmware.set_pool(pool, 0);
      env.firmware.set_dram(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.firmware.set_spill_global(1'b1);
      foreach (queues[i]) env.firmware.set_spill(queues[i], 1'b1, 40, 20, refill_target, 1);
      env.dram.expect_idle = 0;
      env.firmware.commit();
      env.dram.set_region(DRAM_BASE, DRAM_REGION_BLOCKS);
      env.counters.migration = 1;
      spill_queues = queues;
      env.dram.latency = 100;
      env.dram.latency_jitter = 300;
      $display("refill many queues: %0d queues, REFILL_TARGET %0d, %0d packets each", queue_count,
               refill_target, packets_per_queue);

      fork
        begin
          for (int round = 0; round < packets_per_queue; round++) begin
            queues.shuffle();
            foreach (queues[i]) env.send(packet_to(queues[i], 64, 256));
          end
          while (env.ingress.pending() > 0) env.wait_cycles(100);
          // every written block read back
          while (env.dram.blocks_in_use > 0 || env.dram.refill_reads_out > 0) env.wait_cycles(100);
        end
        watch_refill();
      join_any
      disable fork;
      if (stalled) begin
        forever env.wait_cycles(1000);
      end

      finish_migration();
      expect_spill("many spilling queues");
      spilled = 0;
      foreach (spill_queues[i]) if (env.dram.queue_blocks_read[spill_queues[i]] > 0) spilled++;
      $display(
          "refill many queues: %0d of %0d queues had blocks read back, at most %0d queues held written blocks at once (cycle %0d)",
          spilled, queue_count, most_queues_in_dram, most_at);
      if (queue_count > REFILL_TAGS)
        tb_check(most_queues_in_dram > REFILL_TAGS, $sformatf(
                 "at most %0d queues held written blocks at once, the test needs more than %0d",
                 most_queues_in_dram, REFILL_TAGS));
    endtask
  endclass

  // One lossy queue of a 25G port spills 64-byte packets, drains for a while
  // and is then held with TREADY low. Refill is then blocked under
  // configuration A by the refill pool (R + 7 above the ordinary part) and
  // under configuration B by the queue's target (H at or above it). Both
  // blocks are worked out from the registers read before the rounds, and
  // rounds of commits between A and B must present no refill read and leave
  // REFILL_POOL_USED where it was. A decision that took the target of A with
  // the pool of B would issue a burst. +ROUNDS=n sets the number of rounds.
  class test_refill_commit_mix extends sht_mig_test;
    localparam int QUEUE = 0;
    localparam int PACKETS = 3000;
    localparam int SPILL_TH = 600;
    localparam int SPILL_EXIT = 1;
    localparam int REGION_BLOCKS = 4096;
    localparam int TARGET_A = 500;
    localparam int POOL_A = 288;
    localparam int TARGET_B = 50;
    localparam int POOL_B = 5000;
    localparam int LANDING_RESERVE = 160;
    // the smallest reservation, burst 0 with the header
    localparam int FIRST_BURST_CELLS = 7;
    localparam int DRAIN_CYCLES = 14000;
    localparam int HELD_CYCLES = 3000;
    localparam int QUIET_CYCLES = 1000;
    localparam int WAIT_MIN = 2100;
    localparam int WAIT_MAX = 2600;
    localparam int POLL_CYCLES = 250;

    int rounds = 30;
    bit watching;
    longint read_cycle[$];
    int read_tag[$];
    longint read_addr[$];
    longint last_refill_read = -1;
    longint held_from;
    longint commit_at[$];
    bit commit_to_b[$];
    int pool_used_start;
    int pool_used_most;
    longint pool_rise_at = -1;
    int pool_used_least;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      void'($value$plusargs("ROUNDS=%d", rounds));
    endfunction

    // refill reads (ARID below 64) by the cycle of their first presentation
    task automatic watch_reads();
      bit waiting = 0;
      forever begin
        @(posedge env.ctl.clk);
        if (env.dram.vif.arvalid === 1'b1 && env.dram.vif.arid < 64 && !waiting) begin
          last_refill_read = cycle;
          if (watching) begin
            read_cycle.push_back(cycle);
            read_tag.push_back(int'(env.dram.vif.arid));
            read_addr.push_back(longint'(env.dram.vif.araddr));
          end
        end
        waiting = env.dram.vif.arvalid === 1'b1 && env.dram.vif.arready !== 1'b1;
      end
    endtask

    task automatic configure(int target, int pool);
      env.apb.write(REG_QCFG + 20'(16 * QUEUE + 12), {8'h0, 8'd1, 16'(target)});
      env.firmware.set_refill_pool(pool);
    endtask

    // wait until the given cycle, reading REFILL_POOL_USED on the way
    task automatic hold_until(longint when);
      bit [31:0] value;
      while (cycle < when) begin
        env.wait_cycles(when - cycle < POLL_CYCLES ? int'(when - cycle) : POLL_CYCLES);
        env.apb.read(REG_REFILL_POOL_USED, value);
        if (int'(value) > pool_used_most) pool_used_most = int'(value);
        if (int'(value) < pool_used_least) pool_used_least = int'(value);
        if (int'(value) > pool_used_start && pool_rise_at < 0) pool_rise_at = cycle;
      end
    endtask

    // the last commit whose completing cycle is before the given cycle
    function int commit_before(longint when);
      int found = -1;
      foreach (commit_at[i]) if (commit_at[i] < when) found = i;
      return found;
    endfunction

    // Cells of the queue's packets after the last packet ever written to
    // DRAM. T, and any popped cell not yet read, lie among them, because the
    // queue is in order and its spill pops take the head of T.
    function int cells_after_spill();
      int last_seq = -1;
      foreach (env.dram.block_of[b])
      if (env.dram.block_of[b].decoded && env.dram.block_of[b].qid == QUEUE)
        for (int s = 1; s <= env.dram.block_of[b].count && s < 32; s++) begin
          int id = env.dram.block_of[b].slot_id[s];
          if (id >= 0 && env.ledger.sent.exists(id) && int'(env.ledger.sent[id].seq) > last_seq)
            last_seq = int'(env.ledger.sent[id].seq);
        end
      if (last_seq < 0) return -1;
      return int'(env.ledger.next_seq[QUEUE]) - 1 - last_seq;
    endfunction

    // the case before the rounds, from the registers and the rules of Refill
    task automatic check_case(output bit ready);
      bit [31:0] value;
      int onchip;
      int in_dram;
      int state;
      int after_spill;
      int held_low;
      ready = 0;
      tb_check(rounds > 0, $sformatf("+ROUNDS=%0d, at least one round needed", rounds));
      env.apb.read(REG_REFILL_POOL_USED, value);
      pool_used_start = int'(value);
      env.apb.read(REG_QSTAT + 20'(16 * QUEUE), value);
      onchip = int'(value[16:0]);
      read_state(QUEUE, state, in_dram);
      after_spill = cells_after_spill();
      held_low = onchip - after_spill;
      $display("refill commit mix: egress held from cycle %0d, at cycle %0d REFILL_POOL_USED %0d, QSTAT_ONCHIP %0d, QSTAT_DRAM %0d, state %0d, %0d cells after the last packet written to DRAM, so H and the uncommitted refill cells hold at least %0d",
               held_from, cycle, pool_used_start, onchip, in_dram, state, after_spill, held_low);
      $display("refill commit mix: the target of A with the pool of B would give QSTAT_ONCHIP %0d against REFILL_TARGET %0d and R + 8 = %0d against %0d",
               onchip, TARGET_A, pool_used_start + 8, POOL_B - LANDING_RESERVE);

      tb_check(state == 1 && in_dram > 0, $sformatf(
               "precondition: queue %0d is in state %0d with %0d cells in DRAM, SPILLING with cells in DRAM needed",
               QUEUE, state, in_dram));
      tb_check(after_spill >= 0, $sformatf(
               "precondition: no packet of queue %0d was written to DRAM", QUEUE));
      tb_check(env.dram.refill_reads_out == 0 && env.dram.outstanding() == 0 &&
               last_refill_read >= 0 && cycle - last_refill_read >= QUIET_CYCLES, $sformatf(
               "precondition: refill not quiet, %0d refill reads outstanding, %0d bursts in all, last refill read presented at cycle %0d",
               env.dram.refill_reads_out, env.dram.outstanding(), last_refill_read));
      // every packet is one cell, so no queue holds a packet partly
      // committed and the landing loan cannot be taken
      tb_check(pool_used_start + FIRST_BURST_CELLS > POOL_A - LANDING_RESERVE, $sformatf(
               "precondition: under configuration A the landing cells can be reserved, R + %0d = %0d is within REFILL_POOL_SIZE - LANDING_RESERVE = %0d",
               FIRST_BURST_CELLS, pool_used_start + FIRST_BURST_CELLS, POOL_A - LANDING_RESERVE));
      tb_check(after_spill >= 0 && held_low >= TARGET_B, $sformatf(
               "precondition: under configuration B H may be below REFILL_TARGET %0d, QSTAT_ONCHIP %0d less %0d cells that may be in T leaves %0d",
               TARGET_B, onchip, after_spill, held_low));
      ready = rounds > 0 && state == 1 && in_dram > 0 && after_spill >= 0 && env.dram.refill_reads_out == 0 &&
          env.dram.outstanding() == 0 && last_refill_read >= 0 &&
          cycle - last_refill_read >= QUIET_CYCLES &&
          pool_used_start + FIRST_BURST_CELLS > POOL_A - LANDING_RESERVE &&
          held_low >= TARGET_B;
    endtask

    task automatic commit_rounds();
      int to_b_with_read = 0;
      bit read_after[$];
      pool_used_most = pool_used_start;
      pool_used_least = pool_used_start;
      watching = 1;
      for (int round = 0; round < rounds; round++) begin
        configure(TARGET_B, POOL_B);
        env.firmware.commit();
        commit_at.push_back(env.apb.last_commit_cycle - 1);
        commit_to_b.push_back(1);
        hold_until(commit_at[$] + $urandom_range(WAIT_MAX, WAIT_MIN));
        configure(TARGET_A, POOL_A);
        env.firmware.commit();
        commit_at.push_back(env.apb.last_commit_cycle - 1);
        commit_to_b.push_back(0);
        hold_until(commit_at[$] + $urandom_range(WAIT_MAX, WAIT_MIN));
      end
      watching = 0;

      foreach (commit_at[i]) read_after.push_back(0);
      foreach (read_cycle[i]) begin
        int k = commit_before(read_cycle[i]);
        if (k < 0) begin
          tb_error($sformatf(
                   "refill read ARID %0d at 0x%010h presented at cycle %0d before the first COMMIT of the rounds, none expected",
                   read_tag[i], read_addr[i], read_cycle[i]));
          continue;
        end
        read_after[k] = 1;
        tb_error($sformatf(
                 "refill read ARID %0d at 0x%010h presented at cycle %0d, t + %0d after the COMMIT to configuration %s completing at t = %0d; expected no refill read (A: R + %0d = %0d above %0d, B: H at least the target %0d)",
                 read_tag[i], read_addr[i], read_cycle[i], read_cycle[i] - commit_at[k],
                 commit_to_b[k] ? "B" : "A", commit_at[k], FIRST_BURST_CELLS,
                 pool_used_start + FIRST_BURST_CELLS, POOL_A - LANDING_RESERVE, TARGET_B));
      end
      foreach (read_after[k]) if (read_after[k] && commit_to_b[k]) to_b_with_read++;
      $display("refill commit mix: %0d commits, %0d refill reads presented, %0d of %0d commits from A to B followed by a read, REFILL_POOL_USED from %0d up to %0d (first above at cycle %0d), least %0d",
               commit_at.size(), read_cycle.size(), to_b_with_read, rounds, pool_used_start,
               pool_used_most, pool_rise_at, pool_used_least);
      tb_check(read_cycle.size() == 0, $sformatf(
               "%0d refill reads presented in %0d rounds of commits between A and B, none expected",
               read_cycle.size(), rounds));
      tb_check(pool_used_most <= pool_used_start, $sformatf(
               "REFILL_POOL_USED rose from %0d to %0d during the rounds (first above at cycle %0d), no reservation expected",
               pool_used_start, pool_used_most, pool_rise_at));
      // with TREADY low the egress window stays full and nothing is
      // launched, so R cannot fall either
      tb_check(pool_used_least >= pool_used_start, $sformatf(
               "precondition: REFILL_POOL_USED fell from %0d to %0d with the egress held, so A no longer blocks refill",
               pool_used_start, pool_used_least));
    endtask

    virtual task body();
      int queues[$] = '{QUEUE};
      longint start;
      bit ready;

      // pool 0 alone, a refill pool of 288 and a region of 4,096 blocks
      env.firmware.standard_setup(30000);
      for (int pool = 1; pool < 4; pool++) env.firmware.set_pool(pool, 0);
      env.firmware.set_refill_pool(POOL_A);
      env.firmware.set_dram(DRAM_BASE, REGION_BLOCKS);
      env.firmware.set_spill_global(1'b1);
      env.firmware.set_spill(QUEUE, 1'b1, SPILL_TH, SPILL_EXIT, TARGET_A, 1);
      env.dram.expect_idle = 0;
      env.firmware.commit();
      env.dram.set_region(DRAM_BASE, REGION_BLOCKS);
      env.counters.migration = 1;
      spill_queues = queues;
      fork
        watch_reads();
      join_none

      // back to back, then TREADY low after the drain time
      start = cycle;
      for (int i = 0; i < PACKETS; i++) env.send(packet_to(QUEUE, 64, 64));
      env.wait_until(start + DRAIN_CYCLES);
      tb_check(env.ingress.pending() == 0, $sformatf(
               "precondition: %0d packets still waiting at ingress after %0d cycles",
               env.ingress.pending(), DRAIN_CYCLES));
      env.egress.tready_low_percent = 100;
      held_from = cycle;
      env.wait_cycles(HELD_CYCLES);

      // Counters are compared only at the end, because the model learns of a
      // launch from its first egress beat and up to a window of launched
      // beats now waits behind TREADY.
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);

      check_case(ready);
      if (ready) commit_rounds();
      else tb_error("the commit rounds were not run, because the case was not built");

      env.egress.tready_low_percent = 0;
      finish_migration();
      expect_spill("refill commit mix");
    endtask
  endclass

  import "DPI-C" function void sht_sched_egress_beat(longint cycle);
  import "DPI-C" function int sht_sched_check_ranges(
    longint from,
    longint to,
    output int checked
  );
  import "DPI-C" function int sht_sched_check_deficits(
    longint to,
    output int checked,
    output int constrained
  );
  import "DPI-C" function int sht_sched_check_strict_configs(
    longint to,
    output int checked
  );

  // Queue ranges, modes and quanta redrawn at every commit. The fed queues
  // 0 to fed_queues - 1 stay backlogged with packets of 64 to 3,000 bytes.
  // Every commit gives each egress class a run of 0 to 4 queues, with gaps
  // between runs, so queues move between classes and ports and some wait
  // outside every range. STRICT and QUANTUM (0 included) are drawn at the
  // queue, class and port levels, and the egress stream is throttled in
  // phases. The model follows each queue's deficit across the commits, and
  // checks that no queue is launched outside every range and that strict
  // children keep their precedence. A last configuration, all weighted,
  // follows, in which the class shares of port 4 and the queue shares of its
  // classes are judged. +COMMITS=n sets the commits of the churn and
  // +STEADY=0 leaves out the share windows.
  class test_sched_range_churn extends sht_sched_test;
    localparam int COMMIT_PERIOD = 2000;
    localparam int MAX_RUN = 4;
    // the 100G port, the only one that sends enough packets per child in a
    // window for the share tolerance
    localparam int JUDGED_PORT = 4;

    int fed_queues = 200;
    int commits = 40;
    bit steady = 1;
    int run_base[48];
    int run_count[48];
    longint commit_at[$];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 6_000_000;
      void'($value$plusargs("COMMITS=%d", commits));
      void'($value$plusargs("STEADY=%d", steady));
    endfunction

    // every accepted egress beat, for the model's launch bound
    task automatic watch_beats();
      forever begin
        @(posedge env.ctl.clk);
        if (env.eg_vif.tvalid === 1'b1 && env.eg_vif.tready === 1'b1) sht_sched_egress_beat(cycle);
      end
    endtask

    function int draw_quantum();
      int pick = $urandom_range(99);
      if (pick < 10) return 0;
      if (pick < 55) return $urandom_range(512, 64);
      return $urandom_range(4096, 513);
    endfunction

    function void draw_runs();
      int order[48];
      int next = $urandom_range(3);
      foreach (order[e]) order[e] = e;
      order.shuffle();
      foreach (order[i]) begin
        int e = order[i];
        int n = $urandom_range(MAX_RUN);
        if (next + n > fed_queues) n = next < fed_queues ? fed_queues - next : 0;
        run_base[e]  = n > 0 ? next : 0;
        run_count[e] = n;
        if (n > 0) next += n + $urandom_range(3, 1);
      end
    endfunction

    // the commit without polling, so that the next configuration is written
    // while the tables refresh
    task automatic commit_now();
      env.apb.write(REG_COMMIT, 32'h1);
      env.firmware.last_commit = cycle;
      env.firmware.region_active = env.firmware.region_shadow;
      env.firmware.group_active = env.firmware.group_shadow;
      env.firmware.lossless_active.push_back(env.firmware.lossless_mask());
      env.firmware.lossless_from.push_back(env.apb.last_commit_cycle);
      commit_at.push_back(env.apb.last_commit_cycle);
    endtask

    // class and port words go to the flop shadows at once, queue modes wait
    // for the table refresh
    task automatic write_churn_config();
      draw_runs();
      for (int e = 0; e < 48; e++) begin
        env.firmware.set_eclass(e / 8, e % 8, run_base[e], run_count[e]);
        set_class(e, $urandom_range(99) < 15, 1'b0, draw_quantum());
      end
      for (int port = 0; port < 6; port++)
        set_port(port, $urandom_range(99) < 15, 1'b0, draw_quantum());
      for (int e = 0; e < 48; e++)
        for (int q = run_base[e]; q < run_base[e] + run_count[e]; q++)
          set_queue_mode(q, $urandom_range(99) < 15, draw_quantum());
    endtask

    // every fed queue in a range and every child weighted, with quanta that
    // let a window hold many rounds
    task automatic write_steady_config();
      int next = 0;
      for (int e = 0; e < 48; e++) begin
        int n = fed_queues / 48 + (e < fed_queues % 48 ? 1 : 0);
        env.firmware.set_eclass(e / 8, e % 8, next, n);
        set_class(e, 1'b0, 1'b0, $urandom_range(1024, 256));
        for (int q = next; q < next + n; q++) set_queue_mode(q, 1'b0, $urandom_range(1024, 256));
        next += n;
      end
      for (int port = 0; port < 6; port++) set_port(port, 1'b0, 1'b0, $urandom_range(1024, 256));
    endtask

    virtual task body();
      longint churn_from;
      longint churn_to;
      longint from;
      longint to;
      int throttle[5] = '{0, 25, 50, 75, 90};
      int checked;
      int constrained;
      int failed;

      env.firmware.set_pool(0, 60000);
      for (int pool = 1; pool < 4; pool++) env.firmware.set_pool(pool, 0);
      for (int port = 0; port < 6; port++) env.firmware.set_credit_init(port, $urandom_range(400, 72));
      for (int q = 0; q < fed_queues; q++) env.firmware.set_queue(q, 0, 2000);
      write_churn_config();
      env.firmware.commit();
      commit_at.push_back(env.apb.last_commit_cycle);
      fork
        watch_beats();
      join_none
      for (int q = 0; q < fed_queues; q++) feed(q, $urandom_range(15, 6), 64, 3000);
      start_feeder();
      churn_from = cycle;

      for (int i = 0; i < commits; i++) begin
        longint due = commit_at[$] + COMMIT_PERIOD;
        if (i % 2 == 0) env.egress.tready_low_percent = throttle[$urandom_range(4)];
        write_churn_config();
        tb_check(cycle < due, $sformatf(
                 "configuration %0d written at cycle %0d, after its commit was due at %0d", i,
                 cycle, due));
        env.wait_until(due);
        commit_now();
      end
      churn_to = cycle;
      env.egress.tready_low_percent = 0;

      // A last configuration holds every fed queue, all weighted, and new
      // packets are of 64 to 512 bytes. A commit keeps every deficit, up to
      // 68 KB after a quantum of 0, so the queues of port 4 are first left
      // to empty, which clears the deficits of its queues and classes.
      env.wait_cycles(1100);
      write_steady_config();
      env.firmware.commit();
      commit_at.push_back(env.apb.last_commit_cycle);
      for (int q = 0; q < fed_queues; q++)
        feed(q, env.firmware.queue_port[q] == JUDGED_PORT ? 0 : $urandom_range(15, 6), 64, 512);
      if (steady) begin
        longint limit = cycle + 400_000;
        bit waiting = 1;
        while (waiting && cycle < limit) begin
          env.wait_cycles(500);
          waiting = 0;
          for (int q = 0; q < fed_queues; q++)
            if (env.firmware.queue_port[q] == JUDGED_PORT &&
                longint'(sent[q]) != env.egress.queue_packets[q] - seen_base[q])
              waiting = 1;
        end
        tb_check(!waiting, $sformatf("the queues of port %0d never emptied", JUDGED_PORT));
        $display("range churn: the queues of port %0d empty at cycle %0d", JUDGED_PORT, cycle);
        for (int q = 0; q < fed_queues; q++)
          if (env.firmware.queue_port[q] == JUDGED_PORT) feed(q, $urandom_range(15, 6), 64, 512);
        env.wait_cycles(int'(WARMUP));
        from = cycle;
        env.wait_cycles(int'(PHASE));
      end else begin
        from = cycle;
        env.wait_cycles(int'(TAIL));
      end
      to = cycle;
      env.wait_cycles(int'(SPAN_TAIL));

      // the model knows a packet once it has left, so judge after the drain
      stop_feeding();
      env.settle();
      failed = sht_sched_check_ranges(churn_from, cycle, checked);
      $display("range churn: %0d packets checked against the ranges of their launch, %0d outside every range",
               checked, failed);
      tb_check(checked > 0, "no packet left during the churn");
      tb_check(failed == 0, $sformatf("%0d packets launched while their queue was outside every range",
                                      failed));
      failed = sht_sched_check_deficits(cycle, checked, constrained);
      $display("range churn: deficits followed through %0d commits, %0d class configurations with two or more queues backlogged throughout (%0d queue terms), %0d failed",
               commit_at.size(), checked, constrained, failed);
      tb_check(checked > 0, "no class held two weighted queues backlogged through a configuration");
      tb_check(failed == 0, $sformatf(
               "%0d class configurations whose launches no one deficit per queue explains", failed));
      failed = sht_sched_check_strict_configs(cycle, checked);
      $display("range churn: %0d launches judged for strict precedence within their configuration, %0d broke it",
               checked, failed);
      tb_check(checked > 0, "no launch was judged for strict precedence");
      tb_check(failed == 0, $sformatf(
               "%0d launches of a lower child while a strict child was backlogged", failed));
      if (steady) begin
        check_shares($sformatf("class shares, port %0d, after the churn", JUDGED_PORT),
                     LEVEL_CLASS, JUDGED_PORT, from, to);
        for (int e = 8 * JUDGED_PORT; e < 8 * JUDGED_PORT + 8; e++)
          check_shares($sformatf("queue shares, class %0d, after the churn", e), LEVEL_QUEUE, e,
                       from, to);
      end
      finish();
    endtask
  endclass

  // The two bounds of the Errors section that follow a failing spill write
  // response in cycle F, each reached exactly. Queue 256 spills packets of
  // 1,500 to 9,216 bytes at 150 Gb/s, and queue 0 spills and is refilled
  // beside it at 40 Gb/s into its 25G port.
  //
  // Place rounds: with the write responses held, AWREADY is held low from
  // the first presentation of a first burst, for 1,500 cycles, so the
  // address path fills and blocks are staged behind it. The oldest burst of
  // queue 256 fails in F and AWREADY rises in F + offset, offset from -2 to
  // 1, so that one offset puts the last first burst the abandoned segment
  // may issue at its last place. The test fails unless a first burst of an
  // abandoned segment comes at place 4.
  //
  // Hold rounds: with responses held, ARREADY is held low while a refill
  // read of queue 0 is presented and more wait behind it. Queue 256's oldest
  // burst fails in F and ARREADY rises in F + d, d from 1 to 6, so that the
  // next refill read is presented as early as the hold allows. The test
  // fails unless a refill read is first presented in F + 5 after some round.
  // The slave's checks judge both bounds: no first burst of an abandoned
  // segment later than place 4, and no refill read first presented in F + 1
  // to F + 4. +ROUNDS=n sets the rounds of each kind.
  class test_bresp_bound_exact extends test_bresp_refill_window;
    localparam int VICTIM = 256;
    localparam int REFILLED = 0;
    localparam int RELEASE_OFFSETS = 4;
    localparam int RELEASE_SWEEP = 6;
    localparam int STOP_QUIET = 1500;

    int place_rounds = 16;
    int hold_rounds = 12;
    int least_gap = 1 << 30;
    int gap_rounds;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      queues = '{VICTIM, REFILLED};
      load_gbps = '{150.0, 40.0};
      timeout = 3_000_000;
    endfunction

    task automatic flood_mixed(int q, real gbps, int shortest, int longest);
      real tokens = 0.0;
      sht_packet next = env.make($urandom_range(5), $urandom_range(2), q,
                                 $urandom_range(longest, shortest));
      while (flooding) begin
        @(negedge env.ctl.clk);
        tokens += gbps * 1.0e9 / 8.0 / CLOCK_HZ;
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          env.send(next);
          next = env.make($urandom_range(5), $urandom_range(2), q,
                          $urandom_range(longest, shortest));
        end
      end
    endtask

    function int block_queue(longint addr);
      int b = env.dram.block_index(addr);
      if (b < 0 || !env.dram.block_of.exists(b)) return -1;
      return env.dram.block_of[b].qid;
    endfunction

    // the abandon ends with DRAM_LOST, and the slave counts it once the
    // failing block's last burst is in
    task automatic wait_abandon(int round, longint failed, int abandoned);
      bit [31:0] value;
      int unsigned waited = 0;
      do begin
        env.apb.read(REG_IRQ_STATUS, value);
      end while (!value[IRQ_DRAM_LOST] && cycle - failed < ABANDON_WAIT);
      tb_check(value[IRQ_DRAM_LOST], $sformatf(
               "round %0d: IRQ_STATUS.DRAM_LOST not set %0d cycles after the failing response",
               round, cycle - failed));
      while (env.dram.abandoned_segments == abandoned && waited < ABANDON_WAIT) begin
        @(negedge env.ctl.clk);
        waited++;
      end
      tb_check(env.dram.abandoned_segments == abandoned + 1, $sformatf(
               "round %0d: %0d segments abandoned after one failing response", round,
               env.dram.abandoned_segments - abandoned));
      env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR));
    endtask

    // one failing response of the victim in cycle F, after okay OKAY ones
    task automatic run_script(int okay, longint at, output longint failed, output bit done);
      int first = env.dram.window_cycle.size();
      env.dram.fail_queue = VICTIM;
      env.dram.okay_before = okay;
      env.dram.fail_at = at;
      env.dram.script_run = 1;
      while (env.dram.script_run) @(negedge env.ctl.clk);
      env.dram.hold_responses = 0;
      env.dram.fail_queue = -1;
      done = env.dram.window_cycle.size() > first;
      failed = done ? env.dram.window_cycle[first] : -1;
    endtask

    // AWREADY held low from the first presentation of a first burst, until
    // the address path is full and blocks are staged behind it; the oldest
    // burst of the victim fails in F and AWREADY rises in F + offset
    task automatic place_round(int round, int offset);
      int abandoned = env.dram.abandoned_segments;
      int checked = env.dram.bound_checked;
      longint armed = cycle;
      longint failed;
      bit done;

      env.dram.hold_responses = 1;
      env.dram.hold_first_bursts = 1;
      while (!env.dram.aw_held && cycle - armed < READ_WAIT) @(negedge env.ctl.clk);
      env.dram.hold_first_bursts = 0;
      if (!env.dram.aw_held) begin
        tb_error($sformatf("place round %0d: no first burst presented within %0d cycles", round,
                           READ_WAIT));
        env.dram.hold_responses = 0;
        return;
      end
      env.wait_cycles(STOP_QUIET);
      env.dram.aw_release_at = cycle + 20 + offset;
      run_script(0, cycle + 20, failed, done);
      env.dram.aw_held = 0;
      if (!done) begin
        tb_error($sformatf("place round %0d: no spill write response of queue %0d failed", round,
                           VICTIM));
        return;
      end
      wait_abandon(round, failed, abandoned);
      env.wait_cycles(4000);
      $display("place round %0d (AWREADY low until F%s%0d): F = %0d, %0d late first bursts of the abandoned segment, latest place so far %0d",
               round, offset < 0 ? "" : "+", offset, failed, env.dram.bound_checked - checked,
               env.dram.bound_max_place);
    endtask

    task automatic hold_round(int round, int release_after);
      int abandoned = env.dram.abandoned_segments;
      int index = env.dram.spill_write_failed.size();
      longint armed = cycle;
      longint failed;
      longint held;
      bit done;
      bit found = 0;

      // ARREADY low while a refill read of the refilled queue is presented,
      // with the victim's write responses held
      env.dram.hold_responses = 1;
      while (!found && cycle - armed < READ_WAIT) begin
        env.dram.ar_held = 1;
        env.dram.ar_release_at = -1;
        held = cycle;
        while (cycle - held < 200 && !(env.dram.vif.arvalid === 1'b1 &&
               env.dram.vif.arid < 64 && block_queue(env.dram.vif.araddr) == REFILLED))
          @(negedge env.ctl.clk);
        found = env.dram.vif.arvalid === 1'b1 && env.dram.vif.arid < 64 &&
            block_queue(env.dram.vif.araddr) == REFILLED;
        if (!found) begin
          env.dram.ar_held = 0;
          env.wait_cycles(50);
        end
      end
      if (!found) begin
        tb_error($sformatf("hold round %0d: no refill read of queue %0d within %0d cycles", round,
                           REFILLED, READ_WAIT));
        env.dram.ar_held = 0;
        env.dram.hold_responses = 0;
        return;
      end
      env.wait_cycles(40);
      env.dram.ar_release_at = cycle + 5 + release_after;
      run_script(0, cycle + 5, failed, done);
      env.dram.ar_held = 0;
      if (!done) begin
        tb_error($sformatf("hold round %0d: no spill write response of queue %0d failed", round,
                           VICTIM));
        return;
      end
      wait_abandon(round, failed, abandoned);
      env.wait_cycles(4000);
      if (env.dram.read_gap_after.size() > index && env.dram.read_gap_after[index] >= 0) begin
        gap_rounds++;
        if (env.dram.read_gap_after[index] < least_gap) least_gap = env.dram.read_gap_after[index];
      end
      $display("hold round %0d (ARREADY low until F + %0d): F = %0d, next refill read first presented in F + %0d",
               round, release_after, failed, env.dram.read_gap_after.size() > index ?
               env.dram.read_gap_after[index] : -1);
    endtask

    virtual task body();
      bit [31:0] value;
      int state;
      int in_dram;
      int rounds_done;
      void'($value$plusargs("ROUNDS=%d", place_rounds));
      hold_rounds = place_rounds;
      rounds_done = place_rounds + hold_rounds;
      setup_region();
      flooding = 1;
      fork
        flood_mixed(VICTIM, load_gbps[0], 1500, 9216);
        flood_mixed(REFILLED, load_gbps[1], 64, 1500);
      join_none
      begin
        longint start = cycle;
        while (env.dram.refill_reads_of[REFILLED] == 0 && cycle - start < 60000)
          @(negedge env.ctl.clk);
        tb_check(env.dram.refill_reads_of[REFILLED] > 0, $sformatf(
                 "queue %0d was not refilled from DRAM within 60000 cycles", REFILLED));
      end
      for (int round = 0; round < place_rounds || round < hold_rounds; round++) begin
        if (round < place_rounds) place_round(round, round % RELEASE_OFFSETS - 2);
        if (round < hold_rounds) hold_round(round, 1 + round % RELEASE_SWEEP);
      end
      flooding = 0;

      env.settle(DRAIN_IDLE_CYCLES, 400_000);
      env.check_counters("flood drained");
      foreach (queues[i]) begin
        env.apb.read(REG_QSTAT + 20'(16 * queues[i] + 12), value);
        state = value[1:0];
        env.apb.read(REG_QSTAT + 20'(16 * queues[i] + 8), value);
        in_dram = value[16:0];
        tb_check(state == 0 && in_dram == 0, $sformatf(
                 "queue %0d in state %0d with %0d cells in DRAM after the drain", queues[i], state,
                 in_dram));
      end
      env.apb.read(REG_BRESP_ERR_CNT, value);
      tb_check(value == env.dram.write_errors && value == rounds_done, $sformatf(
               "BRESP_ERR_CNT %0d after %0d failing responses in %0d rounds", value,
               env.dram.write_errors, rounds_done));

      // both bounds reached, not only kept
      $display("bound exact: latest place of a first burst of an abandoned segment %0d (bound %0d), %0d checked; earliest refill read after a failing response in F + %0d over %0d hold rounds (hold of %0d cycles)",
               env.dram.bound_max_place, env.dram.LATE_FIRST_BURST_PLACES, env.dram.bound_checked,
               least_gap, gap_rounds, env.dram.REFILL_HOLD_CYCLES);
      tb_check(env.dram.bound_max_place == env.dram.LATE_FIRST_BURST_PLACES, $sformatf(
               "no first burst of an abandoned segment came at place %0d (latest %0d)",
               env.dram.LATE_FIRST_BURST_PLACES, env.dram.bound_max_place));
      tb_check(least_gap == env.dram.REFILL_HOLD_CYCLES + 1, $sformatf(
               "no refill read was first presented in F + %0d after a failing response (earliest F + %0d)",
               env.dram.REFILL_HOLD_CYCLES + 1, least_gap));
      env.finish_traffic();
    endtask
  endclass

  function automatic sht_test create_limits_test(string name, sht_env env);
    test_refill_many_queues refill_many_queues;
    test_sched_range_churn sched_range_churn;
    test_bresp_bound_exact bresp_bound_exact;
    test_refill_commit_mix refill_commit_mix;
    case (name)
      "refill_many_queues": begin
        refill_many_queues = new(name, env);
        return refill_many_queues;
      end
      "sched_range_churn": begin
        sched_range_churn = new(name, env);
        return sched_range_churn;
      end
      "refill_commit_mix": begin
        refill_commit_mix = new(name, env);
        return refill_commit_mix;
      end
      "bresp_bound_exact": begin
        bresp_bound_exact = new(name, env);
        return bresp_bound_exact;
      end
      default: return null;
    endcase
  endfunction

endpackage
