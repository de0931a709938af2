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

  function automatic sht_test create_limits_test(string name, sht_env env);
    test_refill_many_queues refill_many_queues;
    test_sched_range_churn sched_range_churn;
    case (name)
      "refill_many_queues": begin
        refill_many_queues = new(name, env);
        return refill_many_queues;
      end
      "sched_range_churn": begin
        sched_range_churn = new(name, env);
        return sched_range_churn;
      end
      default: return null;
    endcase
  endfunction

endpackage
