// the test class is named after its tests, not after the file
/* verilator lint_off DECLFILENAME */

package sht_tb_rate_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;
  import sht_tb_mig_pkg::*;

  class test_line_rate_spill extends sht_mig_test;
    int size;
    int lossy_queues[$] = '{320, 336, 360};
    real lossy_gbps = 30.0;
    int lossy_quantum = 2048;
    longint slices = 10;
    int spilling_polls[$];
    int polls;
    int max_in_dram;

    function new(string test_name, sht_env environment, int bytes);
      super.new(test_name, environment);
      size = bytes;
    endfunction

    function void line_rate_queues(ref int list[$]);
      list.delete();
      for (int p = 0; p < 5; p++) begin
        for (int c = 0; c < 8; c++) begin
          for (int i = 0; i < 7; i++) list.push_back(p * 64 + c * 8 + i);
        end
      end
    endfunction

    function int model_drops(int queues[$]);
      int total = 0;
      foreach (queues[i]) total += sht_model_counter(CNT_STATS_DROPS, queues[i]);
      return total;
    endfunction

    task automatic poll_states(output int spilling);
      int state;
      int in_dram;
      int total_in_dram = 0;
      spilling = 0;
      foreach (lossy_queues[i]) begin
        read_state(lossy_queues[i], state, in_dram);
        if (state == 1) begin
          spilling++;
          spilling_polls[i]++;
        end
        total_in_dram += in_dram;
      end
      if (total_in_dram > max_in_dram) max_in_dram = total_in_dram;
      polls++;
    endtask

    virtual task body();
      real load[6] = '{1.0, 1.0, 1.0, 1.0, 1.0, 0.0};
      int sizes[$];
      int line_queues[$];
      longint warmup = 8000;
      longint window = 60000;
      longint traffic;
      longint start_bytes[6];
      longint end_bytes[6];
      longint t0;
      longint t1;
      int spilled_start;
      int spilled_mark;
      int refilled_start;
      int refilled_mark;
      int spilled_window;
      int refilled_window;
      int spilling;
      int state;
      int in_dram;
      int held_in_dram = 0;
      int drops;
      int offered;
      real total = 0.0;

      sizes.push_back(size);
      line_rate_queues(line_queues);
      void'($value$plusargs("CYCLES=%d", window));
      if ($value$plusargs("LOSSY_GBPS=%d", offered)) lossy_gbps = real'(offered);
      traffic = warmup + window + 2000;

      // spill on three classes of port 5, the standard line-rate limits elsewhere
      setup_spill(lossy_queues, 64, 32, 48, DRAM_REGION_BLOCKS, 4096, 8000);

      // a small quantum makes port 5 turn between its queues well inside the
      // warmup, so each of them falls behind and spills
      foreach (lossy_queues[i]) begin
        env.firmware.set_queue(lossy_queues[i], 0, 8000, 0, 0, 1'b0, lossy_quantum);
        spilling_polls.push_back(0);
      end
      env.firmware.commit();

      // line-rate load on ports 0 to 4, port 5 offered three times its rate
      fork
        paced_traffic(traffic, load, sizes);
        offer(lossy_queues, lossy_gbps, traffic, size, size);
      join_none
      env.wait_cycles(int'(warmup));

      // measurement window in slices
      t0 = cycle;
      for (int p = 0; p < 6; p++) start_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      spilled_start  = env.dram.cells_spilled;
      refilled_start = sht_model_stat(STAT_REFILLED);
      spilled_mark   = spilled_start;
      refilled_mark  = refilled_start;
      $display("window from cycle %0d, port 5 offered %0.1f Gb/s", t0, lossy_gbps);
      poll_states(spilling);
      tb_check(spilling > 0, "no lossy queue SPILLING at the start of the window");
      for (longint s = 1; s <= slices; s++) begin
        env.wait_until(t0 + window * s / slices);
        if (s == slices) begin
          t1 = cycle;
          for (int p = 0; p < 6; p++) end_bytes[p] = env.egress.mac[p].drained_wire_bytes;
        end
        tb_check(env.dram.cells_spilled > spilled_mark, $sformatf(
                 "slice %0d of the window: no cell written to DRAM", s));
        tb_check(sht_model_stat(STAT_REFILLED) > refilled_mark, $sformatf(
                 "slice %0d of the window: no packet refilled from DRAM", s));
        spilled_mark  = env.dram.cells_spilled;
        refilled_mark = sht_model_stat(STAT_REFILLED);
        poll_states(spilling);
        tb_check(spilling > 0, $sformatf("slice %0d of the window: no lossy queue SPILLING", s));
      end
      spilled_window  = spilled_mark - spilled_start;
      refilled_window = refilled_mark - refilled_start;

      // throughput on the wire, line-rate ports against 200 Gb/s
      for (int p = 0; p < 6; p++) begin
        real gbps = gbps_of(real'(end_bytes[p] - start_bytes[p]), t1 - t0);
        if (p < 5) total += gbps;
        $display("throughput port %0d: %0.2f Gb/s on the wire (line rate %0.0f)", p, gbps,
                 port_rate_gbps(p));
      end
      $display("throughput ports 0 to 4: %0.2f Gb/s over %0d cycles, ingress backlog %0d packets",
               total, t1 - t0, env.ingress.pending());
      tb_check(total >= 0.995 * 200.0, $sformatf(
               "ports 0 to 4 egress %0.2f Gb/s below 200 Gb/s (tolerance 0.5%%)", total));
      $display(
          "window: %0d cells written to DRAM, %0d packets refilled, at most %0d cells in DRAM, %0d polls",
          spilled_window, refilled_window, max_in_dram, polls);
      foreach (lossy_queues[i]) begin
        $display("queue %0d SPILLING at %0d of %0d polls", lossy_queues[i], spilling_polls[i],
                 polls);
        tb_check(spilling_polls[i] > 0, $sformatf(
                 "queue %0d never seen SPILLING in the window", lossy_queues[i]));
      end
      wait fork;

      // port 5 held: H stops at its target and the backlog stays in DRAM
      env.block_port(5);
      settle_migration("port 5 held after the line-rate load");
      foreach (lossy_queues[i]) begin
        read_state(lossy_queues[i], state, in_dram);
        if (in_dram > 0)
          tb_check(state != 0, $sformatf(
                   "queue %0d NORMAL with %0d cells in DRAM", lossy_queues[i], in_dram));
        held_in_dram += in_dram;
      end
      tb_check(held_in_dram > 0, "no cell left in DRAM with port 5 held");
      env.unblock_port(5);
      settle_migration("port 5 drained");
      finish_migration();
      expect_spill("line rate with spill");

      drops = model_drops(line_queues);
      tb_check(drops == 0, $sformatf("%0d line-rate packets dropped", drops));
      drops = model_drops(lossy_queues);
      tb_check(drops == 0, $sformatf("%0d packets of the spilling queues dropped", drops));
    endtask
  endclass

  // Line rate on ports 0 to 4 with the egress stream stalled for the first
  // 2,000 cycles of traffic, so every port starts the window with a backlog
  // and runs of its own packets. Port 4 has a quantum of 8,192 and the others
  // 2,048.
  class test_line_rate_stall extends sht_mig_test;
    localparam int STALL_CYCLES = 2000;
    int size;

    function new(string test_name, sht_env environment, int bytes);
      super.new(test_name, environment);
      size = bytes;
    endfunction

    virtual task body();
      real load[6] = '{1.0, 1.0, 1.0, 1.0, 1.0, 0.0};
      int sizes[$];
      longint warmup = 8000;
      longint window = 60000;
      longint start_bytes[6];
      longint end_bytes[6];
      longint t0;
      longint t1;
      real total = 0.0;

      sizes.push_back(size);
      void'($value$plusargs("CYCLES=%d", window));
      setup_standard(8000);
      for (int p = 0; p < 6; p++)
        env.apb.write(20'h120 + 20'(4 * p), {16'(p == 4 ? 8192 : 2048), 16'h0});
      env.firmware.commit();

      env.egress.tready_low_percent = 100;
      fork
        paced_traffic(warmup + window + 2000, load, sizes);
      join_none
      env.wait_cycles(STALL_CYCLES);
      env.egress.tready_low_percent = 0;
      env.wait_cycles(int'(warmup) - STALL_CYCLES);

      t0 = cycle;
      for (int p = 0; p < 6; p++) start_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      env.wait_cycles(int'(window));
      t1 = cycle;
      for (int p = 0; p < 6; p++) end_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      for (int p = 0; p < 5; p++) begin
        real gbps = gbps_of(real'(end_bytes[p] - start_bytes[p]), t1 - t0);
        total += gbps;
        $display("throughput port %0d: %0.2f Gb/s on the wire (line rate %0.0f)", p, gbps,
                 port_rate_gbps(p));
      end
      $display("throughput ports 0 to 4 after a stall of %0d cycles: %0.2f Gb/s over %0d cycles, ingress backlog %0d packets",
               STALL_CYCLES, total, t1 - t0, env.ingress.pending());
      tb_check(total >= 0.995 * 200.0, $sformatf(
               "ports 0 to 4 egress %0.2f Gb/s below 200 Gb/s after the stall (tolerance 0.5%%)",
               total));
      wait fork;
      env.finish_traffic();
      expect_no_drops();
    endtask
  endclass

  function automatic sht_test create_rate_test(string name, sht_env env);
    test_line_rate_spill line_rate_spill;
    test_line_rate_stall line_rate_stall;
    int size;
    if (name.len() > 16 && name.substr(0, 15) == "line_rate_stall_") begin
      size = name.substr(16, name.len() - 1).atoi();
      if (size < 64 || size > 9216) return null;
      line_rate_stall = new(name, env, size);
      return line_rate_stall;
    end
    if (name.len() <= 16) return null;
    if (name.substr(0, 9) != "line_rate_") return null;
    if (name.substr(name.len() - 6, name.len() - 1) != "_spill") return null;
    size = name.substr(10, name.len() - 7).atoi();
    if (size < 64 || size > 9216) return null;
    line_rate_spill = new(name, env, size);
    return line_rate_spill;
  endfunction

endpackage
