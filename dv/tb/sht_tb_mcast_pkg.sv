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

package sht_tb_mcast_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;
  import sht_tb_mig_pkg::*;

  localparam int MCAST_DEC_OFFSET = 2;
  localparam int GROUP_ENTRIES = 7;
  localparam real RATE_TOLERANCE = 0.01;

  class sht_mcast_test extends sht_mig_test;
    // +UNICAST_ONLY sends each multicast packet as one unicast packet to a
    // random member, to run the test's setup and checks on a design without
    // replication
    bit unicast_only;
    int groups[int][$];
    int copies_offered;
    int mcast_sent;
    int traffic_groups[$];
    int mcast_percent = 35;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      unicast_only = $test$plusargs("UNICAST_ONLY");
    endfunction

    task automatic define_group(int group, int queues[$]);
      env.firmware.set_group(group, queues);
      groups[group] = {};
      foreach (queues[i]) if (queues[i] >= 0) groups[group].push_back(queues[i]);
    endtask

    function sht_packet make_mcast(int port, int prio, int group, int length, bit ecn = 0);
      sht_packet p = new();
      int members[$];
      if (groups.exists(group)) members = groups[group];
      p.port = 3'(port);
      p.prio = 3'(prio);
      p.qid  = 10'(0);
      if (members.size() > 0)
        p.qid = 10'(members[unicast_only?$urandom_range(members.size()-1) : 0]);
      p.ecn = ecn;
      p.mcast = !unicast_only;
      p.no_sequence = unicast_only;
      p.group = 8'(group);
      p.set_length(length);
      env.ledger.stamp(p);
      mcast_sent++;
      copies_offered += unicast_only ? 1 : members.size();
      return p;
    endfunction

    // a group of 1 to 7 distinct random members on the given ports
    function void random_members(int count, int ports[$], ref int queues[$]);
      queues.delete();
      while (queues.size() < count) begin
        int q = random_queue_of_port(ports[$urandom_range(ports.size()-1)]);
        if (!(q inside {queues})) queues.push_back(q);
      end
    endfunction

    // per-queue statistics against the model and the egress monitor
    task automatic check_queue_stats(string where, int queues[$], bit packets = 1);
      bit [31:0] low;
      bit [31:0] high;
      foreach (queues[i]) begin
        int q = queues[i];
        env.apb.read(REG_STATS + 20'(32 * q + 16), low);
        tb_check(low == 32'(sht_model_counter(CNT_STATS_DROPS, q)), $sformatf(
                 "%s: STATS_DROPS[%0d] is %0d, model expects %0d",
                 where,
                 q,
                 low,
                 sht_model_counter(
                     CNT_STATS_DROPS, q
                 )
                 ));
        env.apb.read(REG_STATS + 20'(32 * q + 20), low);
        tb_check(low == 32'(sht_model_counter(CNT_STATS_MARKS, q)), $sformatf(
                 "%s: STATS_MARKS[%0d] is %0d, model expects %0d",
                 where,
                 q,
                 low,
                 sht_model_counter(
                     CNT_STATS_MARKS, q
                 )
                 ));
        if (!packets) continue;
        env.apb.read(REG_STATS + 20'(32 * q), low);
        env.apb.read(REG_STATS + 20'(32 * q + 4), high);
        tb_check({high, low} == 64'(env.egress.queue_packets[q]), $sformatf(
                 "%s: STATS_PKTS[%0d] is %0d, %0d packets left",
                 where,
                 q,
                 {
                   high, low
                 },
                 env.egress.queue_packets[q]
                 ));
        env.apb.read(REG_STATS + 20'(32 * q + 8), low);
        env.apb.read(REG_STATS + 20'(32 * q + 12), high);
        tb_check({high, low} == 64'(env.egress.queue_bytes[q]), $sformatf(
                 "%s: STATS_BYTES[%0d] is %0d, %0d bytes left",
                 where,
                 q,
                 {
                   high, low
                 },
                 env.egress.queue_bytes[q]
                 ));
      end
    endtask

    // after the drain every admitted copy has left exactly once
    function void check_copies(string where);
      tb_check(env.egress.packets_received == longint'(sht_model_stat(STAT_ADMITS)), $sformatf(
               "%s: %0d packets and copies left, the model admitted %0d",
               where,
               env.egress.packets_received,
               sht_model_stat(
                   STAT_ADMITS
               )
               ));
    endfunction

    function void mcast_summary();
      $display(
          "multicast: %0d packets offered with %0d copies, model decided %0d copies, %0d decisions with releases in their window",
          mcast_sent, copies_offered, sht_model_stat(STAT_COPIES), sht_model_stat(STAT_IN_WINDOW));
    endfunction

    // multicast to one of traffic_groups at mcast_percent, else unicast
    function sht_packet next_packet(int sizes[$], int max_length);
      int length = $urandom_range(max_length, 64);
      int group = traffic_groups[$urandom_range(traffic_groups.size()-1)];
      if (sizes.size() > 0) length = sizes[$urandom_range(sizes.size()-1)];
      if ($urandom_range(99) < mcast_percent)
        return make_mcast($urandom_range(5), $urandom_range(7), group, length);
      return random_packet($urandom_range(4), '{length});
    endfunction

    // egress bytes paced at load x 200 Gb/s, every copy counted
    task automatic mixed_traffic(longint cycles, real load, int sizes[$], int max_length = 1500);
      real tokens = 0.0;
      real rate = load * 200.0e9 / 8.0 / CLOCK_HZ;
      longint stop = cycle + cycles;
      sht_packet next = next_packet(sizes, max_length);
      while (cycle < stop) begin
        int copies;
        @(negedge env.ctl.clk);
        tokens += rate;
        copies = next.mcast && groups.exists(next.group) ? groups[next.group].size() : 1;
        if (tokens >= real'((next.length + WIRE_OVERHEAD) * (copies > 0 ? copies : 1))) begin
          tokens -= real'((next.length + WIRE_OVERHEAD) * (copies > 0 ? copies : 1));
          env.send(next);
          next = next_packet(sizes, max_length);
        end
      end
    endtask

    function real mpps(longint packets, longint cycles);
      return real'(packets) * CLOCK_HZ / real'(cycles) / 1.0e6;
    endfunction
  endclass

  class test_mcast_basic extends sht_mcast_test;
    int member_queues[$];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic setup_groups();
      int all_ports[$] = '{0, 1, 2, 3, 4};
      int queues[$];
      int none[$];

      // one to seven distinct members
      for (int g = 1; g <= GROUP_ENTRIES; g++) begin
        random_members(g, all_ports, queues);
        define_group(g, queues);
      end

      // one queue twice, a gap between valid entries, every port, a group of one port
      define_group(8, '{5, 5, 70, 5});
      define_group(9, '{130, -1, 200, -1, -1, 12});
      define_group(10, '{3, 67, 131, 195, 259, 323, 260});
      define_group(11, '{256, 257, 258, 259, 260, 261, 262});
      define_group(12, none);
      foreach (groups[g]) begin
        int members[$] = groups[g];
        foreach (members[i]) member_queues.push_back(members[i]);
      end
      for (int g = 1; g <= 12; g++) traffic_groups.push_back(g);
      member_queues = member_queues.unique();
    endtask

    task automatic poll_qstat(longint cycles);
      bit [31:0] value;
      longint stop = cycle + cycles;
      while (cycle < stop) begin
        env.apb.read(REG_QSTAT + 20'(16 * member_queues[$urandom_range(member_queues.size()-1)]),
                     value);
        env.wait_cycles($urandom_range(20));
      end
    endtask

    // back to back seven-copy packets, as fast as the ingress takes them
    task automatic burst(int count, int length);
      for (int i = 0; i < count; i++)
        env.send(make_mcast($urandom_range(5), $urandom_range(7), 7, length));
    endtask

    virtual task body();
      int sizes_64 [$] = '{64};
      int sizes_any[$];
      setup_standard(8000);
      setup_groups();
      env.firmware.commit();

      mixed_traffic(20000, 0.9, sizes_64);
      env.settle();
      env.check_counters("64-byte packets at line rate");

      // QSTAT reads take decision slots from the copies
      fork
        mixed_traffic(30000, 0.9, sizes_any, 1500);
        poll_qstat(30000);
      join
      env.settle();
      env.check_counters("mixed sizes at line rate");

      burst(60, 64);
      burst(20, 129);
      env.settle();
      env.check_counters("back-to-back seven-copy packets");

      // TLAST early and late on multicast packets
      for (int i = 0; i < 40; i++) begin
        sht_packet p = make_mcast(
            $urandom_range(5), $urandom_range(7), $urandom_range(1, 11), $urandom_range(300, 3000)
        );
        if (i % 3 == 2) p.beats = p.declared_beats() + $urandom_range(1, 3);
        else p.beats = $urandom_range(1, p.declared_beats() - 1);
        env.send(p);
      end
      env.settle();
      env.check_counters("multicast packets with TLAST early and late");

      // the same with TREADY low at times
      env.egress.tready_low_percent = 30;
      mixed_traffic(15000, 0.6, sizes_any, 3000);
      env.finish_traffic();
      check_queue_stats("end of test", member_queues);
      check_copies("end of test");
      tb_check(unicast_only || sht_model_stat(STAT_COPIES) > 0, "no multicast copy was decided");
      mcast_summary();
    endtask
  endclass

  class test_mcast_partial_drop extends sht_mcast_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{64, 65, 66, 67, 72, 73, 74, 75, 80};
      int small_limit = 12;
      env.firmware.standard_setup(4000);

      // queue 64 has a small static limit, 65 and 66 run WRED with ECN
      env.firmware.set_queue(64, 0, small_limit);
      env.firmware.set_wred(1, 4, 40, 2000);
      env.firmware.set_queue(65, 0, 4000, 0, 1, 1'b1);
      env.firmware.set_queue(66, 0, 4000, 0, 1, 1'b1);
      env.firmware.set_global(1'b0, 1'b1);

      // priority 6 alone in pool 3, which five copies of a jumbo packet overfill
      env.firmware.set_pool(3, 600);
      env.firmware.set_prio_pool(6, 3);

      define_group(1, '{64, 65, 66, 67});
      define_group(2, '{67, 64, 66, 65, 64});
      define_group(3, '{72, 73, 74, 75, 80, 72, 73});
      env.firmware.commit();

      // port 1 held so the queues fill
      env.block_port(1);
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 80; i++) begin
          int prio = $urandom_range(5);
          int length = $urandom_range(64, 1200);
          env.send(make_mcast($urandom_range(5), prio, 1 + (i % 2), length, $urandom_range(1)));
          if (i % 8 == 0) env.send(make_mcast($urandom_range(5), 6, 3, $urandom_range(1500, 9216)));
        end
        env.settle();
        env.check_counters($sformatf("port 1 held, round %0d", round), queues);
        check_queue_stats($sformatf("port 1 held, round %0d", round), queues, 1'b0);
        env.egress.mac[1].release_credits(env.firmware.credit_init[1] / 2);
        env.settle();
        env.check_counters($sformatf("after a partial release, round %0d", round), queues);
      end
      env.finish_traffic();
      check_queue_stats("end of test", queues);
      check_copies("end of test");
      tb_check(sht_model_stat(STAT_DROP_REASON + 2) > 0, "no copy was dropped by the pool limit");
      tb_check(sht_model_stat(STAT_DROP_REASON + 3) > 0, "no copy was dropped by the threshold");
      tb_check(sht_model_stat(STAT_DROP_REASON + 4) > 0, "no copy was dropped by WRED");
      tb_check(sht_model_stat(STAT_MARKS) > 0, "no copy was marked");
      tb_check(sht_model_stat(STAT_ADMITS) > 0, "no copy was admitted");
      mcast_summary();
    endtask
  endclass

  class test_mcast_lossless_spilling extends sht_mcast_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    // lossy multicast to groups 1 and 2, lossless multicast to group 3
    task automatic mcast_stream(longint cycles, int every);
      longint stop = cycle + cycles;
      int count = 0;
      while (cycle < stop) begin
        env.wait_cycles(every);
        count++;
        if (count % 3 == 0) env.send(make_mcast(1, 3, 3, $urandom_range(64, 1500)));
        else env.send(make_mcast($urandom_range(4), 0, 1 + count % 2, $urandom_range(64, 1500)));
      end
    endtask

    virtual task body();
      int spilling = 8;
      int normal = 72;
      int lossless_queue = 2 * 64 + 3 * 8;
      int spill_list[$] = '{8};
      int lossy_prios_here[$] = '{0, 1, 2};
      lossy_prios = lossy_prios_here;
      setup_spill(spill_list, 64, 32, 48);

      // ingress class 11 (port 1, priority 3) and egress class (2, 3) lossless
      // in their own pool
      env.firmware.set_prio_pool(3, 2);
      env.firmware.set_class_mode(1, 8'h08);
      env.firmware.set_class_mode(2, 8'h08);
      env.firmware.set_iclass(1 * 8 + 3, 1500, 1200, 600);
      define_group(1, '{normal, spilling});
      define_group(2, '{spilling, normal, lossless_queue});
      define_group(3, '{lossless_queue, spilling});
      env.firmware.commit();

      // queue 8 (port 0, 25 Gb/s) offered 40 Gb/s of lossy traffic spills
      fork
        offer('{spilling}, 40.0, 60000, 64, 1500);
        mcast_stream(60000, 150);
      join
      settle_migration("lossy and lossless multicast on a spilling queue");
      fork
        offer('{spilling}, 40.0, 40000, 64, 1500);
        mcast_stream(40000, 400);
      join
      finish_migration();
      check_copies("end of test");
      expect_spill("end of test");
      tb_check(unicast_only || env.dram.mcast_packets_spilled > 0,
               "no multicast copy was written to DRAM");
      mcast_summary();
    endtask
  endclass

  class test_mcast_reset extends sht_mcast_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic setup();
      setup_standard(3000);
      define_group(1, '{10, 80, 150, 270, 300});
      define_group(2, '{10, 10, 11});
      define_group(3, '{200, 201, 202, 203, 204, 205, 206});
      env.firmware.commit();
    endtask

    task automatic traffic(longint cycles);
      int any_size[$];
      traffic_groups = '{1, 2, 3};
      mixed_traffic(cycles, 0.7, any_size, 1500);
    endtask

    // an APB read whose setup phase is in the current cycle
    task automatic read_now(bit [19:0] addr, output bit [31:0] value, output bit err,
                            output int waited);
      env.apb.vif.psel = 1'b1;
      env.apb.vif.penable = 1'b0;
      env.apb.vif.pwrite = 1'b0;
      env.apb.vif.paddr = addr;
      env.apb.vif.pstrb = 4'h0;
      @(negedge env.ctl.clk);
      env.apb.vif.penable = 1'b1;
      waited = 0;
      forever begin
        @(posedge env.ctl.clk);
        if (env.apb.vif.pready === 1'b1 || waited > 5000) break;
        waited++;
      end
      value = env.apb.vif.prdata;
      err   = env.apb.vif.pslverr;
      tb_check(waited <= 5000, $sformatf("read of 0x%05h after reset never completed", addr));
      @(negedge env.ctl.clk);
      env.apb.idle();
    endtask

    // reset with copies in flight; in the first cycle after it a multicast
    // first beat, and a flop register or a multicast table access
    task automatic reset_with_copies(bit table_access);
      sht_packet pending;
      bit [31:0] value;
      bit err;
      int waited;
      int none[$];
      longint released;
      longint init_seen;
      env.ingress.manual = 1;
      env.ctl.rst_n = 1'b0;
      env.egress.in_reset = 1;
      env.ingress.flush();
      env.egress.abandon_open();
      env.clear_state();
      groups.delete();
      pending = make_mcast(2, 1, 3, 200);
      env.in_vif.tvalid = 1'b1;
      env.in_vif.tdata = pending.beat_data(0);
      env.in_vif.tkeep = '1;
      env.in_vif.tlast = 1'b0;
      env.in_vif.tuser = pending.sideband();
      repeat (10) @(negedge env.ctl.clk);
      env.apb.tables_ready = 0;

      // the first beat stays on the stream, the driver takes it over
      env.ctl.rst_n = 1'b1;
      env.egress.in_reset = 0;
      released = cycle;
      env.ingress.first_accept = -1;
      env.send(pending);
      env.ingress.manual = 0;
      if (table_access) begin
        read_now(REG_MCAST + 20'(32 * 3 + 4), value, err, waited);
        tb_check(!err && value == 32'h0, $sformatf(
                 "MCAST[3][1] read first after reset: 0x%08h, PSLVERR %0b", value, err));
        tb_check(waited > 0, "multicast table read completed before INIT_DONE");
      end else begin
        read_now(REG_ID, value, err, waited);
        tb_check(!err && value == BLOCK_ID && waited == 0, $sformatf(
                 "ID read first after reset: 0x%08h after %0d wait cycles", value, waited));
      end
      init_seen = released;
      do begin
        env.apb.read(REG_STATUS, value);
        if (!value[0]) init_seen = cycle;
      end while (!value[0]);
      tb_check(init_seen - released < INIT_DONE_MAX, $sformatf(
               "INIT_DONE still low %0d cycles after reset", init_seen - released));
      env.apb.tables_ready = 1;
      env.dram.init_done   = 1;
      if (!table_access) begin
        env.apb.write(REG_MCAST + 20'(32 * 3), 32'h8000_0000 | 32'd40);
        env.apb.read(REG_MCAST + 20'(32 * 3), value);
        tb_check(value == (32'h8000_0000 | 32'd40), $sformatf(
                 "MCAST[3][0] shadow reads 0x%08h after a write", value));
        env.firmware.set_group(3, none);
      end
      env.settle(200);
      tb_check(env.ingress.first_accept >= init_seen - 1, $sformatf(
               "first ingress beat after reset taken at cycle %0d, INIT_DONE still low at %0d",
               env.ingress.first_accept,
               init_seen
               ));
      $display("reset released at %0d, INIT_DONE low until %0d, first beat taken at %0d", released,
               init_seen, env.ingress.first_accept);
    endtask

    // traffic that stops in a cycle where an egress beat is offered
    task automatic traffic_until_reset(int cycles);
      fork
        begin
          fork
            traffic(cycles + 4000);
          join_none
          env.wait_cycles(cycles);
          for (int i = 0; i < 4000 && env.eg_vif.tvalid !== 1'b1; i++) @(negedge env.ctl.clk);
          tb_check(env.eg_vif.tvalid === 1'b1, "no egress beat in flight to reset");
          disable fork;
        end
      join
    endtask

    virtual task body();
      env.egress.tready_low_percent = 20;
      setup();
      traffic_until_reset(3000 + $urandom_range(2000));
      reset_with_copies(1'b0);
      env.check_counters("after the first reset");
      setup();
      traffic(5000);
      env.settle();
      env.check_counters("traffic after the first reset");
      traffic_until_reset(1000 + $urandom_range(1500));
      reset_with_copies(1'b1);
      env.check_counters("after the second reset");
      setup();
      traffic(5000);
      env.finish_traffic();
      tb_check(sht_model_counter(CNT_MCAST_DISCARD, 0) >= 1 || unicast_only,
               "the multicast packet held over the reset was not discarded");
      mcast_summary();
    endtask
  endclass

  // A multicast packet of c copies takes c decision slots, so 64-byte packets
  // offered back to back are accepted at one every c cycles, and a packet of
  // b beats at one every max(c, b) cycles. Paced at the line rates, 64-byte
  // copies fill 200 Gb/s of egress on ports 0 to 4 for groups of one, two and
  // seven queues.
  class test_mcast_rate extends sht_mcast_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 2_000_000;
    endfunction

    // packets taken by the ingress in a window of back-to-back offers
    task automatic measure(string what, int group, bit unicast_between, int length,
                           real expected_cycles);
      longint window = 12000;
      longint start_packets;
      longint start_cycle;
      real rate;
      real expected = CLOCK_HZ / expected_cycles / 1.0e6;
      int offered = 0;
      bit stop = 0;

      // the feeder keeps the ingress mailbox from running dry
      fork
        while (!stop) begin
          while (env.ingress.queue.num() < 64) begin
            env.send(make_mcast(offered % 5, offered % 4, group, length));
            if (unicast_between)
              env.send(env.make(offered % 5, offered % 4, (offered % 5) * 64 + 7, 64));
            offered++;
          end
          @(negedge env.ctl.clk);
        end
      join_none
      env.wait_cycles(2000);
      start_packets = env.ingress.packets_sent;
      start_cycle   = cycle;
      env.wait_cycles(int'(window));
      rate = mpps(env.ingress.packets_sent - start_packets, cycle - start_cycle);
      stop = 1;
      @(negedge env.ctl.clk);
      if (unicast_between) rate = rate / 2.0;
      $display("multicast rate, %s: %0.2f Mpps (%0.1f million copies per second), spec %0.2f Mpps",
               what, rate, rate * real'(unicast_only ? 1 : groups[group].size()), expected);
      tb_check(rate >= (1.0 - RATE_TOLERANCE) * expected, $sformatf(
               "%s: %0.2f Mpps, below %0.2f Mpps by more than 1%%", what, rate, expected));
      drop_offers();
      env.settle();
      env.check_counters(what);
    endtask

    // the packet on the stream finishes, the rest are never sent
    function void drop_offers();
      sht_packet p;
      while (env.ingress.queue.try_get(p)) env.ledger.sent.delete(p.id);
    endfunction

    // 64-byte packets to the groups in turn, paced so that their copies reach
    // ports 0 to 4 at exactly the line rates, and the egress wire rate of the
    // ports over the window
    task automatic fill_egress(string what, int order[$]);
      longint warmup = 5000;
      longint window = 20000;
      longint stop;
      longint t0;
      longint start_bytes[5];
      real rate = 200.0e9 / 8.0 / CLOCK_HZ;
      real tokens = 0.0;
      real total = 0.0;
      int next = 0;
      int copies;
      stop = cycle + warmup + window + 500;
      fork
        while (cycle < stop) begin
          @(negedge env.ctl.clk);
          tokens += rate;
          copies = unicast_only ? 1 : groups[order[next]].size();
          if (tokens >= real'(copies * (64 + WIRE_OVERHEAD))) begin
            tokens -= real'(copies * (64 + WIRE_OVERHEAD));
            env.send(make_mcast($urandom_range(5), 1, order[next], 64));
            next = (next + 1) % order.size();
          end
        end
      join_none
      env.wait_cycles(int'(warmup));
      t0 = cycle;
      for (int p = 0; p < 5; p++) start_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      env.wait_cycles(int'(window));
      for (int p = 0; p < 5; p++) begin
        real gbps = real'(env.egress.mac[p].drained_wire_bytes - start_bytes[p]) * 8.0 *
            CLOCK_HZ / real'(cycle - t0) / 1.0e9;
        total += gbps;
        $display("%s: port %0d at %0.2f Gb/s on the wire (line rate %0.0f)", what, p, gbps,
                 port_rate_gbps(p));
      end
      $display("%s: ports 0 to 4 at %0.2f Gb/s, ingress backlog %0d packets", what, total,
               env.ingress.pending());
      tb_check(total >= 0.995 * 200.0, $sformatf(
               "%s: ports 0 to 4 egress %0.2f Gb/s below 200 Gb/s (tolerance 0.5%%)", what, total));
      wait fork;
      env.settle();
      env.check_counters(what);
    endtask

    virtual task body();
      int members[7] = '{7, 71, 135, 199, 263, 15, 79};
      int low[4] = '{1, 65, 129, 193};
      int high[4] = '{257, 265, 273, 281};
      int queues [$];
      setup_standard(1000);
      for (int copies = 1; copies <= GROUP_ENTRIES; copies++) begin
        queues.delete();
        for (int i = 0; i < copies; i++) queues.push_back(members[i]);
        define_group(copies, queues);
      end

      // one queue: groups 16 to 19 on ports 0 to 3, group 20 on port 4
      for (int p = 0; p < 4; p++) define_group(16 + p, '{low[p]});
      define_group(20, '{high[0]});

      // two queues: ports 0 and 1, ports 2 and 3, two queues of port 4
      define_group(24, '{low[0], low[1]});
      define_group(25, '{low[2], low[3]});
      define_group(26, '{high[0], high[1]});

      // Seven queues: groups 32 to 35 each leave out one of ports 0 to 3 and
      // take four queues of port 4, and group 36 takes ports 0 to 3 and three
      // queues of port 4. In turn with group 36, every port gets copies in
      // proportion to its line rate.
      for (int skip = 0; skip < 4; skip++) begin
        queues.delete();
        for (int p = 0; p < 4; p++) if (p != skip) queues.push_back(low[p]);
        foreach (high[i]) queues.push_back(high[i]);
        define_group(32 + skip, queues);
      end
      define_group(36, '{low[0], low[1], low[2], low[3], high[0], high[1], high[2]});
      env.firmware.commit();

      fill_egress("64-byte copies, groups of one", '{20, 16, 20, 17, 20, 18, 20, 19});
      fill_egress("64-byte copies, groups of two", '{24, 26, 25, 26});
      fill_egress("64-byte copies, groups of seven", '{32, 36, 33, 36, 34, 36, 35, 36});

      measure("64 bytes, 7 copies", 7, 1'b0, 64, 7);
      measure("64 bytes, 4 copies", 4, 1'b0, 64, 4);
      measure("64 bytes, 2 copies", 2, 1'b0, 64, 2);
      measure("64 bytes, 1 copy", 1, 1'b0, 64, 1);
      measure("7 copies of 1,500 bytes", 7, 1'b0, 1500, 12);
      measure("64 bytes, 7 copies, unicast behind each", 7, 1'b1, 64, 8);
      env.finish_traffic();
      check_copies("end of test");
      mcast_summary();
    endtask
  endclass

  function automatic sht_test create_mcast_test(string name, sht_env env);
    test_mcast_basic mcast_basic;
    test_mcast_partial_drop mcast_partial_drop;
    test_mcast_lossless_spilling mcast_lossless_spilling;
    test_mcast_reset mcast_reset;
    test_mcast_rate mcast_rate;
    case (name)
      "mcast_basic": begin
        mcast_basic = new(name, env);
        return mcast_basic;
      end
      "mcast_partial_drop": begin
        mcast_partial_drop = new(name, env);
        return mcast_partial_drop;
      end
      "mcast_lossless_spilling": begin
        mcast_lossless_spilling = new(name, env);
        return mcast_lossless_spilling;
      end
      "mcast_reset": begin
        mcast_reset = new(name, env);
        return mcast_reset;
      end
      "mcast_rate": begin
        mcast_rate = new(name, env);
        return mcast_rate;
      end
      default: return null;
    endcase
  endfunction

endpackage
