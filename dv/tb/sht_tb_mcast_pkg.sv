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
      int spilling_too = 9;
      int normal = 72;
      int lossless_queue = 2 * 64 + 3 * 8;
      int spill_list[$] = '{8, 9};
      int lossy_prios_here[$] = '{0, 1, 2};
      lossy_prios = lossy_prios_here;
      setup_spill(spill_list, 64, 32, 48);

      // ingress class 11 (port 1, priority 3) and egress class (2, 3) lossless
      // in their own pool
      env.firmware.set_prio_pool(3, 2);
      env.firmware.set_class_mode(1, 8'h08);
      env.firmware.set_class_mode(2, 8'h08);
      // three copies per packet, so (XOFF + 144) x 3 stays within pool 2
      env.firmware.set_iclass(1 * 8 + 3, 1100, 900, 600);
      define_group(1, '{normal, spilling, spilling_too});
      define_group(2, '{spilling, normal, spilling_too, lossless_queue});
      define_group(3, '{lossless_queue, spilling_too, spilling});
      env.firmware.commit();

      // queues 8 and 9 (port 0, 25 Gb/s) offered 40 Gb/s of lossy traffic spill
      fork
        offer(spill_list, 40.0, 60000, 64, 1500);
        mcast_stream(60000, 150);
      join
      settle_migration("lossy and lossless multicast on a spilling queue");
      fork
        offer(spill_list, 40.0, 40000, 64, 1500);
        mcast_stream(40000, 400);
      join
      finish_migration();
      check_copies("end of test");
      expect_spill("end of test");
      foreach (spill_list[i])
      tb_check(unicast_only || env.dram.mcast_spilled_on.exists(spill_list[i]), $sformatf(
               "no multicast copy of queue %0d was written to DRAM", spill_list[i]));
      mcast_summary();
    endtask
  endclass

  class test_mcast_reset extends sht_mcast_test;
    int reset_hold = 10;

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

    // reset with copies in flight; in the first cycle after it a multicast
    // first beat, and a flop register or a table access
    task automatic reset_with_copies(bit table_access);
      sht_packet pending;
      bit [31:0] value;
      int none[$];
      longint released;
      longint init_seen;
      groups.delete();
      pending = make_mcast(2, 1, 3, 200);
      env.reset_pulse(reset_hold, pending, table_access, released, init_seen);
      if (!table_access) begin
        env.apb.write(REG_MCAST + 20'(32 * 3), 32'h8000_0000 | 32'd40);
        env.apb.read(REG_MCAST + 20'(32 * 3), value);
        tb_check(value == (32'h8000_0000 | 32'd40), $sformatf(
                 "MCAST[3][0] shadow reads 0x%08h after a write", value));
        env.firmware.set_group(3, none);
      end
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

  class test_mcast_group_commit extends sht_mcast_test;
    int group = 5;
    int old_members[$] = '{16, 80};
    int new_members[$] = '{144, 208, 17};
    int commits = 24;
    longint active_from[$];
    bit active_new[$];
    sht_packet offered[$];
    int copies_seen[longint];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    static function longint key(int unsigned id, int qid);
      return longint'(id) * 1024 + qid;
    endfunction

    task automatic watch_egress();
      forever begin
        longint k;
        @(env.egress.packet_started);
        k = key(env.egress.last_started_id, env.egress.last_started_queue);
        copies_seen[k] = copies_seen.exists(k) ? copies_seen[k] + 1 : 1;
      end
    endtask

    // the group and the second old member's limit, in the shadow bank
    task automatic configure(bit to_new);
      if (to_new) define_group(group, new_members);
      else define_group(group, old_members);
      env.firmware.set_queue(old_members[1], 0, to_new ? 0 : 8000);
    endtask

    function bit new_at(longint when);
      bit result = 0;
      foreach (active_from[i]) if (active_from[i] <= when) result = active_new[i];
      return result;
    endfunction

    task automatic burst(int count);
      for (int i = 0; i < count; i++) begin
        sht_packet p = make_mcast($urandom_range(5), $urandom_range(2), group, $urandom_range(64, 256));
        offered.push_back(p);
        env.send(p);
      end
    endtask

    // Members come from the configuration of the first beat's cycle, and each
    // copy is decided under the configuration of its own decision cycle. The
    // second old member takes no copy under the new configuration, so a
    // packet whose first beat precedes the commit and whose copy for it is
    // decided after the commit loses that copy.
    task automatic judge(output int in_flight, output int split);
      longint chain = -1;
      in_flight = 0;
      split = 0;
      foreach (offered[n]) begin
        sht_packet p = offered[n];
        bit members_new = new_at(p.first_cycle);
        int members[$] = members_new ? new_members : old_members;
        int others[$] = members_new ? old_members : new_members;
        longint first_decision = p.first_cycle + MCAST_DEC_OFFSET;
        longint last_decision;

        // a packet's first copy waits for the slot after the last copy of the packet ahead
        if (chain + 1 > first_decision) first_decision = chain + 1;
        last_decision = first_decision + members.size() - 1;
        chain = last_decision;
        if (new_at(last_decision) != members_new) in_flight++;
        foreach (members[i]) begin
          longint decided = first_decision + i;
          bit admitted = !(members[i] == old_members[1] && new_at(decided));
          int count = copies_seen.exists(key(p.id, members[i])) ? copies_seen[key(p.id, members[i])] : 0;
          if (members[i] == old_members[1] && !members_new && new_at(decided)) split++;
          tb_check(count == int'(admitted), $sformatf(
                   "packet %0d, first beat at %0d, %s group: %0d copies on queue %0d decided at %0d, %0d expected",
                   p.id,
                   p.first_cycle,
                   members_new ? "new" : "old",
                   count,
                   members[i],
                   decided,
                   admitted
                   ));
        end
        foreach (others[i]) begin
          int q = others[i];
          if (q inside {members}) continue;
          tb_check(!copies_seen.exists(key(p.id, q)), $sformatf(
                   "packet %0d, first beat at %0d: a copy left queue %0d of the other group",
                   p.id, p.first_cycle, q));
        end
      end
    endtask

    virtual task body();
      int in_flight;
      int split;
      setup_standard(8000);
      configure(1'b0);
      env.firmware.commit();
      active_from.push_back(env.apb.last_commit_cycle);
      active_new.push_back(1'b0);
      fork
        watch_egress();
      join_none

      // a burst of back-to-back packets runs through each commit
      for (int i = 0; i < commits; i++) begin
        bit to_new = i % 2 == 0;
        configure(to_new);
        fork
          burst(16);
        join_none
        env.wait_cycles($urandom_range(8, 40));
        env.firmware.commit();
        active_from.push_back(env.apb.last_commit_cycle);
        active_new.push_back(to_new);
        env.settle(200);
      end
      env.finish_traffic();
      judge(in_flight, split);
      tb_check(in_flight >= commits / 2, $sformatf(
               "%0d packets had copies decided on both sides of a commit", in_flight));
      tb_check(split >= 1, "no packet of the old group had its copy decided under the new limit");
      $display("%0d commits under traffic, %0d packets offered, %0d in flight at a commit, %0d decided across it",
               commits, offered.size(), in_flight, split);
      mcast_summary();
    endtask
  endclass

  // Unicast and multicast, lossy and lossless classes, spill with DRAM
  // errors, egress back-pressure and commits, mixed at random phase by
  // phase. Every phase ends at a quiescent point where the counters and the
  // per-queue statistics are compared with the model.
  class test_random_mix extends sht_mcast_test;
    int phases = 6;
    int spill_list[$] = '{0, 1, 8, 9, 72, 256, 257, 264};
    int wred_queues[$] = '{128, 129, 130, 131};
    int lossless_ports[$] = '{1, 2};
    int lossless_prio = 3;
    int small_groups[$];
    int touched[$];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 8_000_000;
    endfunction

    // Groups of two to seven members with one spilling queue each. A block
    // that starts a segment with copies alone can fit two spilling members
    // of a group, which the testbench then cannot judge exactly, so the
    // groups with several spilling members are left to
    // mcast_lossless_spilling and spill_abandon_mcast.
    task automatic setup_mix_groups();
      int all_ports[$] = '{0, 1, 2, 3, 4};
      for (int g = 1; g <= 6; g++) begin
        int queues[$];
        queues.push_back(spill_list[$urandom_range(spill_list.size()-1)]);
        while (queues.size() < (g <= 3 ? 3 : 2 + $urandom_range(5))) begin
          int q = random_queue_of_port(all_ports[$urandom_range(all_ports.size()-1)]);
          if (q % 64 != 63 && !(q inside {spill_list}) && !(q inside {queues}))
            queues.push_back(q);
        end
        queues.shuffle();
        define_group(g, queues);
        if (queues.size() <= 3) small_groups.push_back(g);
        traffic_groups.push_back(g);
      end
      // one queue named twice
      define_group(7, '{200, spill_list[0], 200});
      small_groups.push_back(7);
      traffic_groups.push_back(7);
    endtask

    task automatic setup_mix();
      int lossy[$] = '{0, 1, 2, 4, 5, 6, 7};
      lossy_prios = lossy;
      errors_injected = 1;
      env.dram.errors_expected = 1;
      dram_latency_from_args(120);
      env.dram.latency_jitter = 200;
      setup_spill(spill_list, 64, 32, 96);

      // lossless priority 3 on ports 1 and 2 in pool 2, which holds nothing
      // else; its multicast groups have at most three members
      env.firmware.set_pool(1, 2000);
      env.firmware.set_pool(2, 8000);
      env.firmware.set_prio_pool(lossless_prio, 2);
      foreach (lossless_ports[i]) begin
        env.firmware.set_class_mode(lossless_ports[i], 8'(1 << lossless_prio));
        env.firmware.set_iclass(lossless_ports[i] * 8 + lossless_prio, 600, 500, 600);
      end

      // WRED with ECN marking on a few queues
      env.firmware.set_global(1'b0, 1'b1);
      env.firmware.set_wred(1, 16, 200, 300);
      foreach (wred_queues[i]) env.firmware.set_queue(wred_queues[i], 0, 30000, 0, 1, 1'b1);
      setup_mix_groups();
      env.firmware.commit();
    endtask

    function void note_queue(int q);
      if (!(q inside {touched})) touched.push_back(q);
    endfunction

    function sht_packet mix_packet(int max_length);
      int length = $urandom_range(99) < 5 ? $urandom_range(9216, 1501) :
          $urandom_range(max_length, 64);
      bit lossless = $urandom_range(99) < 12;
      int port = lossless ? lossless_ports[$urandom_range(1)] : $urandom_range(5);
      int prio = lossless ? lossless_prio : lossy_prios[$urandom_range(lossy_prios.size()-1)];
      if ($urandom_range(99) < 30) begin
        int group = lossless ? small_groups[$urandom_range(small_groups.size()-1)] :
            traffic_groups[$urandom_range(traffic_groups.size()-1)];
        int members[$] = groups[group];
        foreach (members[i]) note_queue(members[i]);
        return make_mcast(port, prio, group, length, 1'($urandom_range(1)));
      end else begin
        int q;
        case ($urandom_range(2))
          0: q = spill_list[$urandom_range(spill_list.size()-1)];
          1: q = wred_queues[$urandom_range(wred_queues.size()-1)];
          default: q = random_queue_of_port($urandom_range(4));
        endcase
        if (q % 64 == 63) q--;
        note_queue(q);
        return env.make(port, prio, q, length, 1'($urandom_range(1)));
      end
    endfunction

    // egress bytes paced at load x 200 Gb/s, every copy counted
    task automatic mix_traffic(longint cycles, real load, int max_length);
      real tokens = 0.0;
      real rate = load * 200.0e9 / 8.0 / CLOCK_HZ;
      longint stop = cycle + cycles;
      sht_packet next = mix_packet(max_length);
      while (cycle < stop) begin
        int copies;
        @(negedge env.ctl.clk);
        tokens += rate;
        copies = next.mcast ? groups[next.group].size() : 1;
        if (tokens >= real'((next.length + WIRE_OVERHEAD) * copies)) begin
          tokens -= real'((next.length + WIRE_OVERHEAD) * copies);
          env.send(next);
          next = mix_packet(max_length);
        end
      end
    endtask

    // a configuration change committed under traffic
    task automatic commit_change();
      int q = spill_list[$urandom_range(spill_list.size()-1)];
      case ($urandom_range(2))
        0: begin
          bit enable = !env.firmware.spill_queue[q];
          env.firmware.set_spill(q, enable, 64, 32, 96);
          $display("cycle %0d: commit turns spill of queue %0d %s", cycle, q, enable ? "on" : "off");
        end
        1: begin
          int g = traffic_groups[$urandom_range(traffic_groups.size()-1)];
          int queues[$] = groups[g];
          queues.shuffle();
          define_group(g, queues);
          $display("cycle %0d: commit reorders group %0d", cycle, g);
        end
        default: begin
          int w = wred_queues[$urandom_range(wred_queues.size()-1)];
          env.firmware.set_queue(w, 0, $urandom_range(200, 30000), 0, 1, 1'b1);
          $display("cycle %0d: commit changes the limit of queue %0d", cycle, w);
        end
      endcase
      env.firmware.commit();
    endtask

    // a DRAM error of one kind, armed part way into the phase
    task automatic arm_error(longint after);
      int kind = $urandom_range(3);
      env.wait_cycles(after);
      case (kind)
        0: env.dram.fail_data_beats = 1 + $urandom_range(1);
        1: env.dram.fail_header = 1;
        2: env.dram.fail_next_writes = 1;
        default: begin
        end
      endcase
      $display("cycle %0d: DRAM error of kind %0d armed", cycle, kind);
    endtask

    virtual task body();
      setup_mix();
      for (int phase = 0; phase < phases; phase++) begin
        longint cycles = 10000 + $urandom_range(10000);
        real load = 0.4 + 0.1 * $urandom_range(5);
        bit hold = $urandom_range(2) == 0;
        env.egress.tready_low_percent = 10 * $urandom_range(3);
        $display("phase %0d: %0d cycles at %0.1f of 200 Gb/s, TREADY low %0d%%, port 4 %s", phase,
                 cycles, load, env.egress.tready_low_percent, hold ? "held" : "open");
        if (hold) env.block_port(4);
        fork
          mix_traffic(cycles, load, $urandom_range(1) ? 1500 : 9216);
          arm_error($urandom_range(cycles / 2));
          begin
            env.wait_cycles($urandom_range(1000, cycles - 1000));
            if ($urandom_range(3) != 0) commit_change();
          end
        join
        if (hold) env.unblock_port(4);
        env.dram.fail_data_beats = 0;
        env.dram.fail_header = 0;
        env.dram.fail_next_writes = 0;
        settle_migration($sformatf("phase %0d", phase));
        check_queue_stats($sformatf("phase %0d", phase), touched, 1'b0);
      end
      read_error_counters();
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      finish_migration();
      check_queue_stats("end of test", touched);
      tb_check(env.egress.packets_received == longint'(sht_model_stat(STAT_ADMITS) - sht_model_stat(
               STAT_LOST)), $sformatf(
               "end of test: %0d packets and copies left, the model admitted %0d and lost %0d",
               env.egress.packets_received,
               sht_model_stat(
                   STAT_ADMITS
               ),
               sht_model_stat(
                   STAT_LOST
               )
               ));
      expect_spill("end of test");
      tb_check(env.dram.mcast_packets_spilled > 0, "no multicast copy was written to DRAM");
      tb_check(sht_model_stat(STAT_COPIES) > 0, "no multicast copy was decided");
      $display("random mix: %0d phases, BRESP_ERR_CNT %0d, RRESP_ERR_CNT %0d, DRAM_LOST_BLOCKS %0d, %0d blocks of unsure queue",
               phases, bresp_read, rresp_read, lost_blocks_read, env.dram.ambiguous_blocks);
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

  // Random churn of abandons on eight lossy spilling queues of ports 3 to 5.
  // Storms, in which most queues spill and refill at once, alternate with
  // calm phases, each ended by a pause in which every queue must drain and
  // close within a budget, so that every storm starts new segments. During
  // storms an episode fails write responses of two or three queues within a
  // few hundred cycles, a header read once or twice, or data beats. In one
  // kind of episode the header of a block of A fails on its first read, the
  // read once more is held, the write responses of B and then A fail, and
  // the held read returns with its header failing again 60 to 450 cycles
  // after IRQ_STATUS.DRAM_LOST is set, so that it belongs to a segment that
  // is already abandoned. Each group has one spilling member, because the
  // slave can only guess the queue of a block of copies that fits two
  // spilling members once errors are injected.
  class test_abandon_churn extends sht_mcast_test;
    localparam real CALM_LOAD = 0.2;
    localparam int STORM_MIN = 20000;
    localparam int STORM_MAX = 40000;
    localparam int CALM_MIN = 20000;
    localparam int CALM_MAX = 30000;
    localparam int EPISODE_GAP_MIN = 2500;
    localparam int EPISODE_GAP_MAX = 6000;
    localparam int AIM_WAIT = 3000;
    localparam int HEADER_WAIT = 20000;
    localparam int ABANDON_WAIT = 20000;
    localparam int REREAD_HOLD_CAP = 20000;
    localparam int WRITING_WINDOW = 1500;
    localparam int DRAIN_FLOOR = 50000;
    localparam int MCAST_PERCENT = 10;
    int churn_queues[$] = '{192, 201, 256, 257, 266, 275, 320, 330};
    int spill_th[int];
    int traffic_cycles = 500000;
    bit churning;
    bit injector_done;
    bit apb_busy;
    bit storm;
    int checkpoints;
    bit bursting[int];
    real rate[int];
    longint offered_bytes[6];
    longint last_read_at[int];
    longint last_write_at[int];
    int group_of[int];
    int episodes[5];
    int fault_two_reached;
    int abandons_waited;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 3_000_000;
      void'($value$plusargs("CYCLES=%d", traffic_cycles));
    endfunction

    task automatic setup_churn();
      errors_injected = 1;
      env.dram.errors_expected = 1;
      env.dram.latency = 600;
      env.dram.latency_jitter = 600;
      env.dram.write_latency = 5;
      env.dram.write_latency_jitter = 10;
      setup_spill(churn_queues, 320, 100, 300, DRAM_REGION_BLOCKS, 2000);
      foreach (churn_queues[i]) begin
        int q = churn_queues[i];
        int exit_cells = $urandom_range(120, 80);
        spill_th[q] = $urandom_range(400, 200);
        env.firmware.set_spill(q, 1'b1, spill_th[q], exit_cells,
                               spill_th[q] - $urandom_range(60, 20), $urandom_range(4, 1));
        $display("queue %0d: SPILL_TH %0d, SPILL_EXIT %0d", q, spill_th[q], exit_cells);
        last_read_at[q] = -1;
        last_write_at[q] = -1;
        bursting[q] = 0;
        rate[q] = 0.0;
      end
      // one spilling member and one queue that never spills in each group
      define_group(1, '{256, 210});
      define_group(2, '{283, 192});
      define_group(3, '{330, 265});
      group_of[256] = 1;
      group_of[192] = 2;
      group_of[330] = 3;
      env.firmware.commit();
    endtask

    function int churn_length();
      int pick = $urandom_range(99);
      if (pick < 30) return 9216;
      if (pick < 50) return $urandom_range(9215, 257);
      return $urandom_range(256, 64);
    endfunction

    function sht_packet churn_packet(int q);
      int port = $urandom_range(5);
      int prio = $urandom_range(7);
      if (group_of.exists(q) && $urandom_range(99) < MCAST_PERCENT)
        return make_mcast(port, prio, group_of[q], churn_length());
      return env.make(port, prio, q, churn_length());
    endfunction

    function void count_offered(sht_packet p);
      if (!p.mcast) offered_bytes[p.qid/64] += p.length;
      else begin
        int members[$] = groups[p.group];
        foreach (members[i]) offered_bytes[members[i]/64] += p.length;
      end
    endfunction

    // Storms alternate with calm phases. In a storm most queues of a port
    // share 1.2 to 1.8 times its line rate, so they spill and refill at
    // once; in a calm phase every queue takes 20% of its share of the port,
    // so each can drain below its exit and close before the next storm.
    task automatic churn_phases(longint stop);
      while (cycle < stop) begin
        int on[6];
        real load[6];
        longint length = $urandom_range(STORM_MAX, STORM_MIN);
        foreach (on[p]) on[p] = 0;
        foreach (churn_queues[i]) begin
          int q = churn_queues[i];
          bursting[q] = $urandom_range(99) < 75;
          if (bursting[q]) on[q/64]++;
        end
        foreach (load[p]) load[p] = 0.1 * real'($urandom_range(18, 12));
        foreach (churn_queues[i]) begin
          int q = churn_queues[i];
          int p = q / 64;
          rate[q] = bursting[q] ? load[p] * env.egress.mac[p].bytes_per_cycle / real'(on[p]) : 0.0;
        end
        storm = 1;
        $display("cycle %0d: churn: storm of %0d cycles, rates %p", cycle, length, rate);
        while (cycle < stop && length-- > 0) @(negedge env.ctl.clk);
        storm = 0;
        length = $urandom_range(CALM_MAX, CALM_MIN);
        foreach (churn_queues[i]) begin
          int q = churn_queues[i];
          int p = q / 64;
          int sharing = 0;
          foreach (churn_queues[j]) if (churn_queues[j] / 64 == p) sharing++;
          bursting[q] = 0;
          rate[q] = CALM_LOAD * env.egress.mac[p].bytes_per_cycle / real'(sharing);
        end
        $display("cycle %0d: churn: calm of %0d cycles", cycle, length);
        while (cycle < stop && length-- > 0) @(negedge env.ctl.clk);

        // no traffic until every queue has drained, so that each next storm
        // starts new segments and a segment that lost a block shows here
        foreach (churn_queues[i]) rate[churn_queues[i]] = 0.0;
        checkpoints++;
        drain_within(drain_budget(), $sformatf("checkpoint %0d", checkpoints));
      end
      churning = 0;
    endtask

    // twice the longest backlog of a port at its line rate, and a floor
    function longint drain_budget();
      longint budget = 0;
      for (int p = 3; p < 6; p++) begin
        longint backlog = offered_bytes[p] - env.egress.port_bytes[p];
        longint need = longint'(2.0 * real'(backlog) / env.egress.mac[p].bytes_per_cycle);
        $display("churn: port %0d offered %0d bytes, %0d left to send", p, offered_bytes[p],
                 backlog);
        if (need > budget) budget = need;
      end
      return budget + DRAIN_FLOOR;
    endfunction

    // in a storm a queue takes its rate twice over in spells of 500 to 4,000
    // cycles with rests between, so its backlog crosses its thresholds often
    task automatic churn_queue(int q);
      real tokens = 0.0;
      sht_packet next = churn_packet(q);
      int spell = 0;
      bit resting = 0;
      while (churning) begin
        @(negedge env.ctl.clk);
        if (spell-- <= 0) begin
          spell = $urandom_range(4000, 500);
          resting = !resting;
        end
        if (!storm) tokens += rate[q];
        else if (!resting) tokens += 2.0 * rate[q];
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          env.send(next);
          count_offered(next);
          next = churn_packet(q);
        end
      end
    endtask

    // the last cycles in which each queue had a refill read in flight and a
    // spill write outstanding
    task automatic watch_queues();
      int reads[int];
      foreach (churn_queues[i]) reads[churn_queues[i]] = 0;
      forever begin
        env.wait_cycles(10);
        foreach (churn_queues[i]) begin
          int q = churn_queues[i];
          if (env.dram.refill_reads_of[q] != reads[q]) last_read_at[q] = cycle;
          reads[q] = env.dram.refill_reads_of[q];
        end
        foreach (env.dram.b_queue[i]) note_write(env.dram.b_queue[i].id, env.dram.b_queue[i].block);
        foreach (env.dram.aw_queue[i]) note_write(env.dram.aw_queue[i].id, env.dram.aw_queue[i].block);
      end
    endtask

    function void note_write(int id, int b);
      int q;
      if (id >= 32 || b < 0) return;
      q = env.dram.writer_of(b);
      if (q >= 0 && last_write_at.exists(q)) last_write_at[q] = cycle;
    endfunction

    // of the queues not in skip that wrote a block lately, one that takes a
    // storm's traffic and has refill reads in flight when there is one
    function int pick_queue(int candidates[$], int skip[$]);
      int tier[3][$];
      foreach (candidates[i]) begin
        int q = candidates[i];
        if (q inside {skip} || last_write_at[q] < 0 || cycle - last_write_at[q] > WRITING_WINDOW)
          continue;
        tier[0].push_back(q);
        if (!bursting[q]) continue;
        tier[1].push_back(q);
        if (env.dram.reads_in_flight(q) > 0) tier[2].push_back(q);
      end
      // the queue with the most reads in flight, whose abandon takes longest
      if (tier[2].size() > 0) begin
        int best = tier[2][0];
        foreach (tier[2][i])
        if (env.dram.reads_in_flight(tier[2][i]) > env.dram.reads_in_flight(best)) best = tier[2][i];
        return best;
      end
      for (int level = 1; level >= 0; level--)
      if (tier[level].size() > 0) return tier[level][$urandom_range(tier[level].size()-1)];
      return -1;
    endfunction

    function int writing_queue(int skip[$]);
      return pick_queue(churn_queues, skip);
    endfunction

    // the queue of the oldest live spill write response not yet taken, of a
    // queue not in skip, or -1
    function int answering_queue(int skip[$]);
      longint oldest = -1;
      int found = -1;
      foreach (env.dram.b_queue[i]) begin
        int b = env.dram.b_queue[i].block;
        int q = env.dram.writer_of(b);
        if (env.dram.b_queue[i].id >= 32 || q < 0 || !(q inside {churn_queues}) ||
            q inside {skip} || env.dram.block_of[b].failed || env.dram.block_of[b].abandoned)
          continue;
        if (oldest < 0 || env.dram.b_queue[i].issued < oldest) begin
          oldest = env.dram.b_queue[i].issued;
          found = q;
        end
      end
      return found;
    endfunction

    // the next write response of any other queue of the set
    task automatic fail_next_other(int skip[$], output int q, output bit failed);
      longint start = cycle;
      q = answering_queue(skip);
      while (q < 0 && cycle - start < AIM_WAIT) begin
        @(negedge env.ctl.clk);
        q = answering_queue(skip);
      end
      failed = 0;
      if (q >= 0) fail_write(q, failed);
    endtask

    // a queue with a written block whose header is not yet read, one that is
    // also writing when there is one
    function int reading_queue(int skip[$]);
      int found[$];
      int q;
      foreach (env.dram.block_of[b]) begin
        q = env.dram.block_of[b].qid;
        if (!env.dram.block_of[b].decoded || q < 0 || !(q inside {churn_queues}) ||
            q inside {skip} || q inside {found} || env.dram.block_of[b].abandoned ||
            env.dram.block_of[b].failed || env.dram.block_of[b].next_issue != 0)
          continue;
        found.push_back(q);
      end
      q = pick_queue(found, skip);
      if (q >= 0 || found.size() == 0) return q;
      return found[$urandom_range(found.size()-1)];
    endfunction

    // the next ready write response of a block of q fails
    task automatic fail_write(int q, output bit failed);
      longint start = cycle;
      int errors_before = env.dram.write_errors;
      failed = 0;
      if (q < 0) begin
        $display("cycle %0d: churn: no queue with a spill write to fail", cycle);
        return;
      end
      env.dram.fail_queue = q;
      env.dram.fail_queue_writes = 1;
      while (env.dram.fail_queue_writes > 0 && cycle - start < AIM_WAIT) @(negedge env.ctl.clk);
      failed = env.dram.fail_queue_writes == 0;
      env.dram.fail_queue_writes = 0;
      while (failed && env.dram.write_errors == errors_before && cycle - start < AIM_WAIT + 100)
        @(negedge env.ctl.clk);
      env.dram.fail_queue = -1;
      $display("cycle %0d: churn: write response of queue %0d %s", cycle, q,
               failed ? "failed" : "not reached");
    endtask

    // the header of the next block of q read fails n times; the block, or -1
    task automatic fail_header_of(int q, int times, output int block);
      longint start = cycle;
      block = -1;
      if (q < 0) begin
        $display("cycle %0d: churn: no queue with a block to read", cycle);
        return;
      end
      env.dram.fail_header_block = -1;
      env.dram.fail_header_queue = q;
      env.dram.fail_header = times;
      while (env.dram.fail_header_block < 0 && cycle - start < HEADER_WAIT) @(negedge env.ctl.clk);
      block = env.dram.fail_header_block;
      if (block < 0) env.dram.fail_header = 0;
      $display("cycle %0d: churn: header of queue %0d to fail %0d times, block %0d", cycle, q,
               times, block);
    endtask

    function void clear_header_failure();
      env.dram.fail_header = 0;
      env.dram.fail_header_block = -1;
      env.dram.fail_header_queue = -1;
    endfunction

    function int reread_index(int b);
      foreach (env.dram.r_queue[i])
      if (env.dram.r_queue[i].block == b && env.dram.r_queue[i].reread) return i;
      return -1;
    endfunction

    // the injector and the checkpoints share the APB driver
    task automatic take_apb();
      while (apb_busy) @(negedge env.ctl.clk);
      apb_busy = 1;
    endtask

    task automatic locked_state(int q, output int state, output int in_dram);
      take_apb();
      read_state(q, state, in_dram);
      apb_busy = 0;
    endtask

    // IRQ_STATUS.DRAM_LOST within ABANDON_WAIT of the last failure
    task automatic wait_dram_lost(string what, longint from, output longint seen);
      bit [31:0] value;
      seen = -1;
      do begin
        take_apb();
        env.apb.read(REG_IRQ_STATUS, value);
        apb_busy = 0;
      end while (!value[IRQ_DRAM_LOST] && cycle - from < ABANDON_WAIT);
      tb_check(value[IRQ_DRAM_LOST], $sformatf(
               "%s: IRQ_STATUS.DRAM_LOST not set %0d cycles after the failure at cycle %0d", what,
               cycle - from, from));
      if (value[IRQ_DRAM_LOST]) seen = cycle;
      abandons_waited++;
    endtask

    task automatic clear_irq();
      take_apb();
      env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR) |
                    32'(1 << IRQ_RRESP_ERR));
      apb_busy = 0;
    endtask

    // a few short packets right after a queue's failure, so that it can start
    // its next segment while its abandon is still being handled
    task automatic follow_up(int q);
      int packets = $urandom_range(6, 2);
      for (int i = 0; i < packets && churning; i++) begin
        sht_packet p = env.make($urandom_range(5), $urandom_range(7), q, $urandom_range(256, 64));
        env.wait_cycles($urandom_range(80, 10));
        env.send(p);
        count_offered(p);
      end
    endtask

    // write responses of two or three queues within a few hundred cycles
    task automatic write_error_burst();
      int hit[$];
      int count = $urandom_range(99) < 60 ? 3 : 2;
      longint last = -1;
      for (int i = 0; i < count; i++) begin
        int q;
        bit failed;
        if (i > 0 && $urandom_range(99) < 25) begin
          env.wait_cycles($urandom_range(300, 1));
          q = writing_queue(hit);
          fail_write(q, failed);
        end else if (i > 0) fail_next_other(hit, q, failed);
        else begin
          q = writing_queue(hit);
          fail_write(q, failed);
        end
        if (failed) begin
          hit.push_back(q);
          last = cycle;
          fork
            automatic int target = q;
            follow_up(target);
          join_none
        end
      end
      if (last >= 0) begin
        longint seen;
        wait_dram_lost($sformatf("write errors of queues %p", hit), last, seen);
      end
    endtask

    // a header of A fails twice, its read once more held, while B and then A
    // lose a write
    task automatic reread_after_abandon();
      int a = reading_queue('{});
      int b;
      int block;
      int index;
      longint start;
      longint last = -1;
      longint seen;
      bit failed;
      fail_header_of(a, 2, block);
      if (block < 0) begin
        clear_header_failure();
        return;
      end
      start = cycle;
      while (!env.dram.block_of[block].header_reread && !env.dram.block_of[block].abandoned &&
             cycle - start < HEADER_WAIT)
        @(negedge env.ctl.clk);
      index = reread_index(block);
      if (index < 0) begin
        $display("cycle %0d: churn: block %0d of queue %0d not read once more", cycle, block, a);
        clear_header_failure();
        return;
      end
      env.dram.r_queue[index].ready_at = cycle + REREAD_HOLD_CAP;
      b = writing_queue('{a});
      fail_write(b, failed);
      if (failed) last = cycle;
      if ($urandom_range(1)) env.wait_cycles($urandom_range(300, 1));
      fail_write(a, failed);
      if (failed) last = cycle;
      if (last >= 0) wait_dram_lost($sformatf("write errors of queues %0d and %0d", b, a), last,
                                    seen);
      index = reread_index(block);
      if (index >= 0) begin
        int hold = $urandom_range(450, 60);
        env.dram.r_queue[index].ready_at = cycle + hold;
        fault_two_reached++;
        $display("cycle %0d: churn: read once more of block %0d of queue %0d returns in %0d cycles, segment abandoned %0s",
                 cycle, block, a, hold, env.dram.block_of[block].abandoned ? "already" : "not yet");
      end
      start = cycle;
      while (reread_index(block) >= 0 && cycle - start < REREAD_HOLD_CAP) @(negedge env.ctl.clk);
      clear_header_failure();
      if (last < 0 && env.dram.block_of[block].abandoned)
        wait_dram_lost($sformatf("header of queue %0d failed twice", a), cycle, seen);
    endtask

    // a header fails once (read once more) or twice, with or without a write
    // error of another queue
    task automatic header_error(int times);
      int a = reading_queue('{});
      int block;
      longint start;
      longint seen;
      bit failed = 0;
      fail_header_of(a, times, block);
      if (block >= 0 && $urandom_range(1)) begin
        env.wait_cycles($urandom_range(900, 100));
        fail_write(writing_queue('{a}), failed);
      end
      start = cycle;
      while (block >= 0 && env.dram.fail_header > 0 && cycle - start < HEADER_WAIT)
        @(negedge env.ctl.clk);
      start = cycle;
      while (block >= 0 && reread_index(block) >= 0 && cycle - start < HEADER_WAIT)
        @(negedge env.ctl.clk);
      clear_header_failure();
      env.wait_cycles(1500);
      if (failed || (block >= 0 && env.dram.block_of.exists(block) &&
                     env.dram.block_of[block].abandoned))
        wait_dram_lost($sformatf("header of queue %0d failing %0d times", a, times), start, seen);
    endtask

    task automatic data_error();
      longint start = cycle;
      bit failed;
      longint seen;
      env.dram.fail_data_beats = $urandom_range(3, 1);
      if ($urandom_range(1)) begin
        fail_write(writing_queue('{}), failed);
        if (failed) wait_dram_lost("write error beside failed data beats", cycle, seen);
      end
      while (env.dram.fail_data_beats > 0 && cycle - start < HEADER_WAIT) @(negedge env.ctl.clk);
      env.dram.fail_data_beats = 0;
    endtask

    task automatic churn_errors(longint stop);
      while (churning && cycle < stop) begin
        int kind = $urandom_range(99);
        env.wait_cycles($urandom_range(EPISODE_GAP_MAX, EPISODE_GAP_MIN));
        while (!storm && churning && cycle < stop) @(negedge env.ctl.clk);
        if (!churning || cycle >= stop) break;
        clear_irq();
        kind = kind < 55 ? 0 : kind < 75 ? 1 : kind < 83 ? 2 : kind < 91 ? 3 : 4;
        episodes[kind]++;
        $display("cycle %0d: churn: episode of kind %0d", cycle, kind);
        case (kind)
          0: write_error_burst();
          1: reread_after_abandon();
          2: header_error(1);
          3: header_error(2);
          default: data_error();
        endcase
        env.wait_cycles(2000);
      end
      clear_irq();
      injector_done = 1;
    endtask

    // the latest blocks of a queue, for a queue that did not drain
    function void show_blocks(int q);
      longint started[$];
      int list[$];
      foreach (env.dram.block_of[b])
      if (env.dram.block_of[b].decoded && env.dram.block_of[b].qid == q) begin
        list.push_back(b);
        started.push_back(env.dram.block_of[b].started);
      end
      started.sort();
      foreach (list[i]) begin
        int b = list[i];
        if (started.size() > 8 && env.dram.block_of[b].started < started[started.size()-8]) continue;
        $display("churn: queue %0d block %0d, first burst at cycle %0d, %0d cells, %s", q, b,
                 env.dram.block_of[b].started, env.dram.block_of[b].count,
                 env.dram.block_of[b].abandoned ? "abandoned" :
                 env.dram.block_of[b].landed_parts == 4'hF ? "read back" :
                 $sformatf("bursts %b landed", env.dram.block_of[b].landed_parts));
      end
    endfunction

    // every queue of the set NORMAL with nothing in DRAM
    task automatic drain_within(longint budget, string where);
      longint start = cycle;
      bit drained = 0;
      while (!drained && cycle - start < budget) begin
        drained = 1;
        foreach (churn_queues[i]) begin
          int state;
          int in_dram;
          locked_state(churn_queues[i], state, in_dram);
          if (state != 0 || in_dram != 0) drained = 0;
        end
        if (!drained) env.wait_cycles(1000);
      end
      $display("cycle %0d: churn: %s: %s %0d cycles after the traffic stopped, budget %0d", cycle,
               where, drained ? "every queue drained" : "not drained", cycle - start, budget);
      if (drained) return;
      foreach (churn_queues[i]) begin
        int q = churn_queues[i];
        int state;
        int in_dram;
        locked_state(q, state, in_dram);
        tb_check(state == 0 && in_dram == 0, $sformatf(
                 "%s: queue %0d in state %0d with %0d cells in DRAM %0d cycles after the traffic stopped (budget %0d); last refill read of it by cycle %0d, last abandon at cycle %0d",
                 where, q, state, in_dram, cycle - start, budget, last_read_at[q],
                 env.dram.abandoned_at[q]));
        if (state != 0 || in_dram != 0) show_blocks(q);
      end
    endtask

    // a written block that no error reached is read back
    function void check_blocks_read();
      int unread = 0;
      foreach (env.dram.block_of[b]) begin
        if (!env.dram.block_of[b].decoded || env.dram.block_of[b].qid < 0 ||
            env.dram.block_of[b].guessed || env.dram.block_of[b].abandoned ||
            env.dram.block_of[b].failed ||
            env.dram.block_of[b].late == sht_dram_model::LATE_UNDECIDED)
          continue;
        if (env.dram.block_of[b].landed_parts == 4'hF) continue;
        unread++;
        tb_error($sformatf(
                 "block %0d of queue %0d, first burst at cycle %0d, was never read back and no error reached its segment (last abandon of the queue at cycle %0d)",
                 b, env.dram.block_of[b].qid, env.dram.block_of[b].started,
                 env.dram.abandoned_at[env.dram.block_of[b].qid]));
      end
      check_count++;
      $display("churn: %0d written blocks of live segments never read back", unread);
    endfunction

    virtual task body();
      longint stop;
      setup_churn();
      churning = 1;
      stop = cycle + traffic_cycles;
      foreach (churn_queues[i]) begin
        automatic int q = churn_queues[i];
        fork
          churn_queue(q);
        join_none
      end
      fork
        watch_queues();
        churn_errors(stop);
      join_none
      // the last checkpoint is the drain at the end of the traffic
      churn_phases(stop);
      while (!injector_done) @(negedge env.ctl.clk);

      read_error_counters();
      tb_check(bresp_read == env.dram.write_errors, $sformatf(
               "BRESP_ERR_CNT counted %0d, %0d write responses failed", bresp_read,
               env.dram.write_errors));
      // reads discarded after their segment's abandon still count
      tb_check(rresp_read == env.dram.read_error_bursts, $sformatf(
               "RRESP_ERR_CNT counted %0d, %0d read bursts failed, %0d of them after their segment was abandoned",
               rresp_read, env.dram.read_error_bursts, env.dram.read_error_bursts_abandoned));
      clear_irq();
      finish_migration();
      check_blocks_read();
      check_queue_stats("end of test", churn_queues);
      expect_spill("end of test");
      tb_check(env.dram.abandoned_segments > 0, "no segment was abandoned");
      $display("churn: episodes %p (write bursts, reread after abandon, header once, header twice, data beats), %0d reads once more returned after the abandon, %0d abandons waited for",
               episodes, fault_two_reached, abandons_waited);
      $display("churn: %0d segments abandoned, %0d write responses failed, %0d headers failed, %0d read bursts failed (%0d after their segment was abandoned), RRESP_ERR_CNT %0d, DRAM_LOST_BLOCKS %0d, %0d packets lost",
               env.dram.abandoned_segments, env.dram.write_errors, env.dram.header_errors,
               env.dram.read_error_bursts, env.dram.read_error_bursts_abandoned, rresp_read,
               lost_blocks_read, sht_model_stat(STAT_LOST));
      mcast_summary();
    endtask
  endclass

  function automatic sht_test create_mcast_test(string name, sht_env env);
    test_mcast_basic mcast_basic;
    test_mcast_partial_drop mcast_partial_drop;
    test_mcast_lossless_spilling mcast_lossless_spilling;
    test_mcast_reset mcast_reset;
    test_mcast_rate mcast_rate;
    test_mcast_group_commit mcast_group_commit;
    test_random_mix random_mix;
    test_abandon_churn abandon_churn;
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
      "random_mix": begin
        random_mix = new(name, env);
        return random_mix;
      end
      "mcast_group_commit": begin
        mcast_group_commit = new(name, env);
        return mcast_group_commit;
      end
      "mcast_rate": begin
        mcast_rate = new(name, env);
        return mcast_rate;
      end
      "abandon_churn": begin
        abandon_churn = new(name, env);
        return abandon_churn;
      end
      default: return null;
    endcase
  endfunction

endpackage
