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

package sht_tb_timing_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;
  import sht_tb_mig_pkg::*;
  import sht_tb_mcast_pkg::*;

  localparam int IRQ_COMMIT_DONE_BIT = 10;
  localparam int IRQ_LEN_ERR_BIT = 1;

  // Reset taken while a lossless class is past its XOFF, an enabled cause is
  // pending and an APB access completes in the first reset cycle. The reset
  // check of tb_top runs in every cycle with i_rst_n low, the power-up cycle
  // included, and expects every ready, valid, o_apb_pslverr, o_pfc_xoff and
  // o_irq low.
  class test_reset_outputs extends sht_test;
    int rounds = 4;
    // port 1, priority 3
    int lossless_class = 11;
    int held_queue = 900;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      tb_reset_check_power_up = 1;
    endfunction

    task automatic raise_outputs(int round);
      bit [31:0] value;
      int port = lossless_class / 8;
      int prio = lossless_class % 8;
      env.firmware.set_iclass(lossless_class, 4, 2, 300);
      env.firmware.set_prio_pool(prio, 3);
      env.firmware.set_class_mode(port, 8'(1 << prio));
      env.firmware.set_queue(held_queue, 0, 1000);
      env.firmware.commit();

      // the cause: COMMIT_DONE of that commit, or a length error
      if (round % 2 == 0) begin
        env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_COMMIT_DONE_BIT));
      end else begin
        env.apb.write(REG_IRQ_STATUS, 32'h7FF);
        env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_LEN_ERR_BIT));
        env.send(env.make(0, 0, 5, 30));
      end

      // no queue is in a class range, so the class keeps its six cells
      for (int i = 0; i < 6; i++) env.send(env.make(port, prio, held_queue, 64));
      env.settle(100);
      tb_check(env.eg_vif.pfc_xoff[lossless_class] === 1'b1, $sformatf(
               "round %0d: o_pfc_xoff[%0d] is %b before the reset, the class holds six cells over an XOFF of 4",
               round, lossless_class, env.eg_vif.pfc_xoff[lossless_class]));
      tb_check(env.apb.vif.irq === 1'b1, $sformatf(
               "round %0d: o_irq is %b before the reset with an enabled cause pending", round,
               env.apb.vif.irq));
      env.apb.read(REG_IRQ_STATUS, value);
      $display("round %0d: o_pfc_xoff 0x%012h, IRQ_STATUS 0x%03h, o_irq %b at cycle %0d", round,
               env.eg_vif.pfc_xoff, value[10:0], env.apb.vif.irq, cycle);
    endtask

    // An access whose completing cycle is the first cycle with i_rst_n low:
    // a flop read completes in s + 3 and a flop write in s + 1. The requester
    // drops the access in the cycle after.
    task automatic reset_in_access(int round);
      bit write = round % 2 == 1;
      int hold = $urandom_range(1, 6);
      int checked_before;
      longint setup;
      longint released;
      longint init_seen;
      sht_packet first = env.make(0, 0, 6, 64);
      env.ingress.manual = 1;
      @(negedge env.ctl.clk);
      env.apb.vif.psel = 1'b1;
      env.apb.vif.penable = 1'b0;
      env.apb.vif.pwrite = write;
      env.apb.vif.paddr = write ? REG_IRQ_ENABLE : REG_ID;
      env.apb.vif.pwdata = write ? 32'h7FF : 32'h0;
      env.apb.vif.pstrb = write ? 4'hF : 4'h0;
      setup = cycle;
      @(negedge env.ctl.clk);
      env.apb.vif.penable = 1'b1;
      if (!write) repeat (2) @(negedge env.ctl.clk);
      checked_before = tb_reset_cycles_checked;
      env.ctl.rst_n = 1'b0;
      $display("round %0d: %s with setup phase at cycle %0d completes in cycle %0d, the first with i_rst_n low; %0d more reset cycles",
               round, write ? "IRQ_ENABLE write" : "ID read", setup, cycle, hold);
      @(negedge env.ctl.clk);
      tb_check(tb_reset_cycles_checked == checked_before + 1, $sformatf(
               "round %0d: outputs not checked in the first reset cycle %0d", round, cycle - 1));
      env.reset_pulse(hold, first, round % 4 >= 2, released, init_seen);
    endtask

    virtual task body();
      void'($value$plusargs("ROUNDS=%d", rounds));
      tb_check(tb_reset_cycles_checked >= 16, $sformatf(
               "outputs checked in %0d cycles of the first reset, 16 expected from the power-up cycle",
               tb_reset_cycles_checked));
      for (int round = 0; round < rounds; round++) begin
        raise_outputs(round);
        reset_in_access(round);
      end
      tb_check(tb_reset_cycles_checked >= 16 + rounds * 2, $sformatf(
               "outputs checked in only %0d reset cycles", tb_reset_cycles_checked));
      env.finish_traffic();
    endtask
  endclass

  // A COMMIT write that completes in cycle t, with unicast decisions in
  // t - 1, t and t + 1 on queues outside every class range. Decisions up to
  // t take the old configuration and from t + 1 the new one, for flop fields
  // and table fields alike.
  class test_commit_decision_cycle extends sht_test;
    typedef enum int {
      FIELD_POOL_SIZE,
      FIELD_ECN_MODE,
      FIELD_CLASS_MODE,
      FIELD_DESC_RESERVE,
      FIELD_LIMIT
    } field_e;

    localparam int PORT = 0;
    localparam int LOSSY_PRIO = 0;
    // priority 7 is alone in pool 3 when its class is lossless
    localparam int LOSSLESS_PRIO = 7;
    localparam int WRED_HIT_PROFILE = 1;

    int next_queue = 16;
    int cases;
    int misses;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    function string field_name(field_e field);
      case (field)
        FIELD_POOL_SIZE: return "POOL_SIZE[0]";
        FIELD_ECN_MODE: return "GLOBAL_CFG.ECN_MODE";
        FIELD_CLASS_MODE: return "CLASS_MODE[0] bit 7";
        FIELD_DESC_RESERVE: return "DESC_RESERVE";
        default: return "QCFG_ADM.LIMIT";
      endcase
    endfunction

    // the name taken by +FIELD=
    function string field_key(field_e field);
      case (field)
        FIELD_POOL_SIZE: return "pool_size";
        FIELD_ECN_MODE: return "ecn_mode";
        FIELD_CLASS_MODE: return "class_mode";
        FIELD_DESC_RESERVE: return "desc_reserve";
        default: return "limit";
      endcase
    endfunction

    function string value_name(field_e field, bit value);
      case (field)
        FIELD_POOL_SIZE: return value ? "0" : "0x3000";
        FIELD_ECN_MODE: return value ? "1" : "0";
        FIELD_CLASS_MODE: return value ? "lossless" : "lossy";
        FIELD_DESC_RESERVE: return value ? "1,024" : "0x1FFFF";
        default: return value ? "0xFFFF" : "0";
      endcase
    endfunction

    // Outcome of one 64-byte copy under each value, from the decision rules:
    // 0 admit, 1 drop, 2 admit with a mark. Value 1 of POOL_SIZE is the empty
    // pool (rule 4), value 0 of ECN_MODE a WRED drop (rule 6), value 0 of
    // CLASS_MODE a lossy copy over LIMIT 0 (rule 5), value 0 of DESC_RESERVE
    // more than every descriptor (rule 1) and value 0 of LIMIT rule 5.
    function int outcome(field_e field, bit value);
      case (field)
        FIELD_POOL_SIZE: return value ? 1 : 0;
        FIELD_ECN_MODE: return value ? 2 : 1;
        default: return value ? 0 : 1;
      endcase
    endfunction

    function int prio_of(field_e field);
      return field == FIELD_CLASS_MODE ? LOSSLESS_PRIO : LOSSY_PRIO;
    endfunction

    task automatic write_field(field_e field, bit value, int queues[3]);
      case (field)
        FIELD_POOL_SIZE: env.firmware.set_pool(0, value ? 0 : 32'h3000);
        FIELD_ECN_MODE: env.firmware.set_global(1'b0, value);
        FIELD_CLASS_MODE: env.firmware.set_class_mode(PORT, value ? 8'(1 << LOSSLESS_PRIO) : 8'h0);
        FIELD_DESC_RESERVE: env.apb.write(REG_DESC_RESERVE, value ? 32'd1024 : 32'h1FFFF);
        default: foreach (queues[i]) env.apb.write(REG_QCFG + 20'(16 * queues[i]), value ? 32'hFFFF_0000 : 32'h0);
      endcase
    endtask

    task automatic neutral();
      env.firmware.set_pool(0, 32'h3000);
      env.firmware.set_pool(3, 32'h3000);
      env.firmware.set_global(1'b0, 1'b0);
      env.firmware.set_class_mode(PORT, 8'h0);
      env.apb.write(REG_DESC_RESERVE, 32'd1024);
      env.firmware.set_prio_pool(LOSSLESS_PRIO, 3);
      env.firmware.set_iclass(PORT * 8 + LOSSLESS_PRIO, 100, 50, 0);
      env.firmware.set_wred(WRED_HIT_PROFILE, 0, 1, 0);
    endtask

    // every field at its neutral value, then the field under test
    task automatic configure(field_e field, bit value, int queues[3]);
      int limit = field == FIELD_CLASS_MODE ? 0 : 16'hFFFF;
      neutral();
      foreach (queues[i])
        env.firmware.set_queue(queues[i], 0, limit, 0, WRED_HIT_PROFILE, field == FIELD_ECN_MODE);
      write_field(field, value, queues);
      env.firmware.commit();
    endtask

    // Three one-beat packets with their first beats in consecutive cycles,
    // the second in the setup cycle of the COMMIT write; the write completes
    // in the next cycle (a flop write has no wait state). The ingress is
    // idle, so each decision comes UCAST_DEC_OFFSET after its first beat.
    task automatic timed_commit(sht_packet packets[3], output longint completed,
                                output longint accepted[3]);
      int step = 0;
      bit taken;
      completed = -1;
      // numbered before the beats carry their sequence words
      foreach (packets[i]) env.ledger.number(packets[i]);
      while (env.ingress.pending() > 0) @(negedge env.ctl.clk);
      env.ingress.manual = 1;
      env.wait_cycles($urandom_range(2, 9));
      while (step < 3) begin
        @(negedge env.ctl.clk);
        if (step == 0 && env.in_vif.tready !== 1'b1) continue;
        env.in_vif.tvalid = 1'b1;
        env.in_vif.tdata = packets[step].beat_data(0);
        env.in_vif.tkeep = packets[step].beat_keep(0);
        env.in_vif.tlast = 1'b1;
        env.in_vif.tuser = packets[step].sideband();
        if (step == 1) begin
          env.apb.vif.psel = 1'b1;
          env.apb.vif.penable = 1'b0;
          env.apb.vif.pwrite = 1'b1;
          env.apb.vif.paddr = REG_COMMIT;
          env.apb.vif.pwdata = 32'h1;
          env.apb.vif.pstrb = 4'hF;
        end
        if (step == 2) env.apb.vif.penable = 1'b1;
        @(posedge env.ctl.clk);
        taken = env.in_vif.tvalid === 1'b1 && env.in_vif.tready === 1'b1;
        if (step == 2) begin
          tb_check(env.apb.vif.pready === 1'b1 && env.apb.vif.pslverr === 1'b0, $sformatf(
                   "COMMIT write: PREADY %b PSLVERR %b in the first access cycle %0d, an accepted flop write completes there",
                   env.apb.vif.pready, env.apb.vif.pslverr, cycle));
          completed = cycle;
        end
        if (!taken) begin
          tb_error($sformatf("first beat of packet %0d not taken in cycle %0d, so its decision is not where the test places it",
                             step, cycle));
          if (step < 2) continue;
        end
        accepted[step] = cycle;
        sht_model_ingress(packets[step].id, cycle, cycle, packets[step].port, packets[step].prio,
                          packets[step].qid, 0, 0, packets[step].length, packets[step].ecn, 1);
        env.ingress.last_activity = cycle;
        step++;
      end
      @(negedge env.ctl.clk);
      env.ingress.idle();
      env.apb.idle();
      env.ingress.manual = 0;
      if (completed >= 0) begin
        env.apb.note_write(REG_COMMIT, 32'h1, 4'hF, completed + 1);
        env.firmware.note_commit();
      end
      env.firmware.wait_commit_done();
    endtask

    task automatic run_case(field_e field, bit old_value);
      int queues[3];
      sht_packet packets[3];
      longint accepted[3];
      longint decided[3];
      longint completed;
      int preload = field == FIELD_ECN_MODE ? 1 : 0;
      string title;
      foreach (queues[i]) queues[i] = next_queue++;
      title = $sformatf("%s from %s to %s", field_name(field), value_name(field, old_value),
                        value_name(field, !old_value));
      configure(field, old_value, queues);

      // WRED hits only with the queue above WRED_MIN_TH, so one packet each first
      if (preload > 0) begin
        foreach (queues[i]) env.send(env.make(PORT, LOSSY_PRIO, queues[i], 64, 1'b1));
        env.settle(50);
      end
      write_field(field, !old_value, queues);

      foreach (packets[i]) packets[i] = env.make(PORT, prio_of(field), queues[i], 64, 1'b1);
      timed_commit(packets, completed, accepted);
      cases++;
      env.wait_cycles(20);
      sht_model_quiescent(cycle);

      decided[0] = accepted[0] + 1;
      for (int i = 1; i < 3; i++)
        decided[i] = accepted[i] + 1 > decided[i-1] + 1 ? accepted[i] + 1 : decided[i-1] + 1;
      tb_check(decided[1] == completed && decided[0] == completed - 1 && decided[2] == completed + 1,
               $sformatf("%s: decisions in cycles %0d, %0d and %0d around a COMMIT completing in %0d, not t - 1, t and t + 1",
                         title, decided[0], decided[1], decided[2], completed));

      foreach (queues[i]) begin
        bit [31:0] onchip;
        bit [31:0] drops;
        bit [31:0] marks;
        bit value = decided[i] <= completed ? old_value : !old_value;
        int expected = outcome(field, value);
        int model_onchip = sht_model_counter(CNT_ONCHIP, queues[i]);
        int model_drops = sht_model_counter(CNT_STATS_DROPS, queues[i]);
        int model_marks = sht_model_counter(CNT_STATS_MARKS, queues[i]);
        int spec_onchip = preload + (expected != 1 ? 1 : 0);
        string seen;
        env.apb.read(REG_QSTAT + 20'(16 * queues[i]), onchip);
        env.apb.read(REG_STATS + 20'(32 * queues[i] + 16), drops);
        env.apb.read(REG_STATS + 20'(32 * queues[i] + 20), marks);
        seen = onchip == spec_onchip && drops == (expected == 1) && marks == (expected == 2) ?
            "as expected" : "MISMATCH";
        $display("%s, COMMIT done in cycle %0d: decision in cycle %0d (t%s) on queue %0d under %s: expected %s, seen QSTAT_ONCHIP %0d STATS_DROPS %0d STATS_MARKS %0d, %s",
                 title, completed, decided[i], i == 0 ? " - 1" : (i == 1 ? "" : " + 1"), queues[i],
                 value_name(field, value), expected == 1 ? "drop" : (expected == 2 ? "mark" : "admit"),
                 onchip, drops, marks, seen);
        tb_check(model_onchip == spec_onchip && model_drops == (expected == 1) &&
                     model_marks == (expected == 2),
                 $sformatf("%s: the model decides cycle %0d on queue %0d with O_q %0d, %0d drops, %0d marks, not under %s",
                           title, decided[i], queues[i], model_onchip, model_drops, model_marks,
                           value_name(field, value)));
        if (seen != "as expected") misses++;
        tb_check(seen == "as expected", $sformatf(
                 "%s, COMMIT done in cycle %0d: decision in cycle %0d on queue %0d under %s expected %s (QSTAT_ONCHIP %0d, STATS_DROPS %0d, STATS_MARKS %0d), seen QSTAT_ONCHIP %0d STATS_DROPS %0d STATS_MARKS %0d",
                 title, completed, decided[i], queues[i], value_name(field, value),
                 expected == 1 ? "drop" : (expected == 2 ? "mark" : "admit"), spec_onchip,
                 expected == 1, expected == 2, onchip, drops, marks));
      end
      // held packets, so no drain point
      env.counters.check(title, '{queues[0], queues[1], queues[2]});
    endtask

    virtual task body();
      string only;
      bit pick;
      field_e field;
      pick  = $value$plusargs("FIELD=%s", only);
      field = field.first();
      do begin
        if (!pick || only == field_key(field)) begin
          run_case(field, 1'b0);
          run_case(field, 1'b1);
        end
        field = field.next();
      end while (field != field.first());
      tb_check(cases > 0, $sformatf("no field named %s", only));
      $display("commit_decision_cycle: %0d cases, %0d decisions not as the specification gives",
               cases, misses);

      // the held packets leave, so the model also sees every admit and mark on egress
      neutral();
      env.firmware.set_eclass(0, 0, 16, next_queue - 16);
      env.firmware.commit();
      env.finish_traffic();
    endtask
  endclass

  // Multicast packets of 64 bytes offered back to back with every queue in a
  // class range, so launches run while the copies are decided. A group of c
  // copies takes c decision slots per packet, so packet i >= 2 is taken no
  // earlier than the last decision of packet i - 2 and, offered back to back,
  // one every c cycles. Only the second packet may come sooner, one cycle
  // after the first, because two packets may wait for their decisions: N
  // packets span at least (N - 2) c + 1 cycles and at most (N - 1) c.
  class test_mcast_rate_launch extends sht_mcast_test;
    int packets = 400;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 3_000_000;
    endfunction

    // held: no member in a class range, so the copies stay and no drain point is taken
    task automatic measure(string what, int group, bit held = 0);
      sht_packet offered[$];
      int copies = groups[group].size();
      longint last_decision[$];
      longint span;
      longint slow_gaps = 0;
      longint first_slow = -1;
      longint first_slow_gap = 0;
      longint early = -1;
      env.settle(200);
      for (int i = 0; i < packets; i++) begin
        sht_packet p = make_mcast(i % 6, 0, group, 64);
        offered.push_back(p);
        env.send(p);
      end
      while (env.ingress.pending() > 0) @(negedge env.ctl.clk);
      for (int i = 0; i < packets; i++) begin
        longint first = offered[i].first_cycle;
        longint decision = first + sht_tb_mcast_pkg::MCAST_DEC_OFFSET;
        if (i > 0 && last_decision[i-1] + 1 > decision) decision = last_decision[i-1] + 1;
        last_decision.push_back(decision + copies - 1);
        if (i >= 2 && first < last_decision[i-2] && early < 0) early = i;
        if (i > 0 && first - offered[i-1].first_cycle > copies) begin
          slow_gaps++;
          if (first_slow < 0) begin
            first_slow = first;
            first_slow_gap = first - offered[i-1].first_cycle;
          end
        end
      end
      span = offered[packets-1].first_cycle - offered[0].first_cycle;
      $display("%s: %0d packets of %0d copies from cycle %0d to %0d, %0.3f cycles per packet, %0d gaps above %0d (first at cycle %0d, %0d cycles)",
               what, packets, copies, offered[0].first_cycle, offered[packets-1].first_cycle,
               real'(span) / real'(packets - 1), slow_gaps, copies, first_slow, first_slow_gap);
      tb_check(span <= longint'(packets - 1) * copies, $sformatf(
               "%s: %0d packets taken over %0d cycles (%0.3f per packet), one every %0d expected, at most %0d cycles; first gap above %0d at cycle %0d (%0d cycles)",
               what, packets, span, real'(span) / real'(packets - 1), copies,
               longint'(packets - 1) * copies, copies, first_slow, first_slow_gap));
      tb_check(span >= longint'(packets - 2) * copies + 1 && early < 0, $sformatf(
               "%s: %0d packets over %0d cycles, below %0d; packet %0d taken before the last decision of the packet two ahead",
               what, packets, span, longint'(packets - 2) * copies + 1, early));
      env.settle();
      if (held) env.counters.check(what, groups[group]);
      else env.check_counters(what);
    endtask

    virtual task body();
      void'($value$plusargs("PACKETS=%d", packets));
      define_group(1, '{300, 600});
      define_group(2, '{301, 302});
      define_group(3, '{5, 700});
      define_group(4, '{300, 600, 100});
      define_group(5, '{0, 130, 260, 390, 520, 650, 760});
      for (int q = 0; q < 768; q++) env.firmware.set_queue(q, 0, 16'hFFFF);
      env.firmware.commit();
      measure("queues 300 and 600, no queue in a class range", 1, 1'b1);

      for (int e = 0; e < 48; e++) env.firmware.set_eclass(e / 8, e % 8, 16 * e, 16);
      env.firmware.commit();
      measure("queues 300 and 600 (ports 2 and 4)", 1);
      measure("queues 301 and 302 (port 2)", 2);
      measure("queues 5 and 700 (ports 0 and 5)", 3);
      measure("queues 300, 600 and 100 (ports 2, 4 and 0)", 4);
      measure("seven queues on ports 0 to 5", 5);
      env.finish_traffic();
      check_copies("end of test");
      mcast_summary();
    endtask
  endclass

  // A COMMIT completing in cycle t with no class waiting on DRAM: COMMIT_BUSY
  // is set from t + 1 to t + 1 + INIT_CYCLES, and COMMIT_DONE with
  // IRQ_STATUS.COMMIT_DONE is set in the cycle after the first with
  // COMMIT_BUSY clear. A flop read returns the value of its first access
  // cycle, which is placed in t + 1025, t + 1026 and t + 1027 in turn, and
  // o_irq with only COMMIT_DONE enabled must first rise in t + 1027 (t + 1028
  // allowed for the one cycle in which o_irq follows IRQ_STATUS).
  class test_commit_done_timing extends sht_test;
    localparam int INIT_CYCLES = 1024;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic watch_irq(longint from, longint to, output longint first_high);
      first_high = -1;
      while (cycle <= to) begin
        @(posedge env.ctl.clk);
        if (cycle >= from && first_high < 0 && env.apb.vif.irq === 1'b1) first_high = cycle;
      end
    endtask

    task automatic one_commit(int offset);
      bit [31:0] value;
      bit err;
      longint t;
      longint irq_high;
      longint taken;
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_COMMIT_DONE_BIT));
      env.apb.write(REG_DESC_RESERVE, 32'(1000 + offset));
      env.apb.write(REG_COMMIT, 32'h1);
      t = env.apb.last_taken;
      env.firmware.note_commit();
      fork
        watch_irq(t + 1, t + INIT_CYCLES + 8, irq_high);
      join_none
      env.wait_until(t + offset - 2);
      env.apb.access(1'b0, REG_STATUS, 32'h0, 4'h0, value, err);
      taken = env.apb.last_taken;
      $display("COMMIT completed in cycle %0d: STATUS 0x%08h taken in cycle t + %0d", t, value,
               taken - t);
      tb_check(taken == t + offset, $sformatf("STATUS read taken in cycle t + %0d, t + %0d intended",
                                              taken - t, offset));
      tb_check(value[3] == (taken <= t + 1 + INIT_CYCLES) && value[1] == (taken >= t + INIT_CYCLES + 3),
               $sformatf("COMMIT completed in cycle %0d: STATUS read in t + %0d gives COMMIT_BUSY %0d COMMIT_DONE %0d, expected %0d and %0d",
                         t, taken - t, value[3], value[1], taken <= t + 1 + INIT_CYCLES,
                         taken >= t + INIT_CYCLES + 3));
      wait fork;
      tb_check(irq_high == t + INIT_CYCLES + 3 || irq_high == t + INIT_CYCLES + 4, $sformatf(
               "COMMIT completed in cycle %0d: o_irq with COMMIT_DONE enabled first high in t + %0d, t + %0d expected (or one cycle later)",
               t, irq_high - t, INIT_CYCLES + 3));
      env.firmware.wait_commit_done();
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_COMMIT_DONE_BIT], $sformatf("IRQ_STATUS 0x%03h lacks COMMIT_DONE", value));
    endtask

    virtual task body();
      for (int round = 0; round < 6; round++) one_commit(INIT_CYCLES + 1 + round % 3);
      env.finish_traffic();
    endtask
  endclass

  // A class with cells held is made lossless by a commit with its S_k at or
  // above ICLASS_XOFF: its XOFF rises within XOFF_LAT_MAX cycles of the
  // commit and stays. With S_k below XOFF it stays low, and a commit that
  // makes the class lossy again clears it within XOFF_LAT_MAX. The model
  // times the rise as well.
  class test_xoff_lossless_commit extends sht_test;
    localparam int XOFF_LAT_MAX = 8;
    int port = 2;
    int prio = 5;
    int held_queue = 950;
    int held_cells;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    // level of o_pfc_xoff[k] in each cycle from the commit's first active cycle on
    task automatic commit_and_watch(bit [7:0] mode, int span, ref bit levels[$],
                                    output longint first_active);
      int k = port * 8 + prio;
      env.firmware.set_class_mode(port, mode);
      env.apb.write(REG_COMMIT, 32'h1);
      first_active = env.apb.last_taken + 1;
      env.firmware.note_commit();
      levels.delete();
      while (cycle < first_active - 1) @(posedge env.ctl.clk);
      for (int i = 0; i < span; i++) begin
        @(posedge env.ctl.clk);
        levels.push_back(env.eg_vif.pfc_xoff[k] === 1'b1);
      end
      env.firmware.wait_commit_done();
    endtask

    task automatic round(int xoff, int cells);
      int k = port * 8 + prio;
      bit levels[$];
      longint first_active;
      int first_high = -1;
      int last_low = -1;
      env.firmware.set_prio_pool(prio, 2);
      env.firmware.set_iclass(k, xoff, xoff / 2, 400);
      env.firmware.set_queue(held_queue, 0, 2000);
      env.firmware.set_class_mode(port, 8'h0);
      env.firmware.commit();
      for (int i = 0; i < cells; i++) env.send(env.make(port, prio, held_queue, 64));
      env.settle(50);
      held_cells += cells;
      tb_check(env.eg_vif.pfc_xoff[k] === 1'b0, "XOFF high for a lossy class");

      commit_and_watch(8'(1 << prio), 40, levels, first_active);
      foreach (levels[i]) begin
        if (levels[i] && first_high < 0) first_high = i;
        if (!levels[i]) last_low = i;
      end
      $display("class %0d with %0d cells made lossless at cycle %0d with XOFF %0d: o_pfc_xoff first high %0d cycles after, last low %0d",
               k, held_cells, first_active, xoff, first_high, last_low);
      if (held_cells >= xoff)
        tb_check(first_high >= 0 && last_low < XOFF_LAT_MAX, $sformatf(
                 "class %0d with S_k %0d made lossless with XOFF %0d at cycle %0d: o_pfc_xoff low %0d cycles after the commit, high within %0d expected",
                 k, held_cells, xoff, first_active, last_low, XOFF_LAT_MAX));
      else
        tb_check(first_high < 0, $sformatf(
                 "class %0d with S_k %0d made lossless with XOFF %0d at cycle %0d: o_pfc_xoff high %0d cycles after the commit",
                 k, held_cells, xoff, first_active, first_high));

      commit_and_watch(8'h0, 40, levels, first_active);
      first_high = -1;
      foreach (levels[i]) if (levels[i]) first_high = i;
      tb_check(first_high < XOFF_LAT_MAX, $sformatf(
               "class %0d made lossy at cycle %0d: o_pfc_xoff still high %0d cycles after the commit",
               k, first_active, first_high));
    endtask

    virtual task body();
      round(8, 12);
      round(24, 12);
      round(100, 12);
      // the held packets leave
      env.firmware.set_eclass(port, prio, held_queue, 1);
      env.firmware.commit();
      env.finish_traffic();
    endtask
  endclass

  // IRQ_STATUS.WATERMARK of pool 0, with cells held on a queue outside every
  // class range: set when an admission brings POOL_USED up to POOL_SIZE and
  // when a commit lowers POOL_SIZE to POOL_USED or below, and not set by a
  // commit that leaves POOL_SIZE above POOL_USED.
  class test_watermark_commit extends sht_test;
    localparam int IRQ_WATERMARK_BIT = 8;
    int held_queue = 910;
    int held_cells;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic expect_watermark(string what, bit expected);
      bit [31:0] value;
      env.wait_cycles(8);
      env.apb.read(REG_IRQ_STATUS, value);
      $display("%s: POOL_USED[0] %0d, IRQ_STATUS 0x%03h", what, held_cells, value[10:0]);
      tb_check(value[IRQ_WATERMARK_BIT] == expected, $sformatf(
               "%s: IRQ_STATUS.WATERMARK %0d with POOL_USED[0] %0d, %0d expected", what,
               value[IRQ_WATERMARK_BIT], held_cells, expected));
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
    endtask

    task automatic hold(int packets);
      for (int i = 0; i < packets; i++) env.send(env.make(0, 0, held_queue, 64));
      env.settle(50);
      held_cells += packets;
    endtask

    task automatic pool_commit(int cells);
      env.firmware.set_pool(0, cells);
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      env.firmware.commit();
    endtask

    virtual task body();
      env.firmware.set_queue(held_queue, 0, 1000);
      env.firmware.commit();
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      hold(10);
      expect_watermark("10 cells held in a pool of 0x3000", 1'b0);

      pool_commit(11);
      expect_watermark("POOL_SIZE[0] lowered to 11 with 10 cells used", 1'b0);
      hold(1);
      expect_watermark("an admission brings POOL_USED[0] to POOL_SIZE[0] of 11", 1'b1);
      hold(1);
      held_cells--;
      expect_watermark("a copy dropped by the pool rule at POOL_SIZE[0] of 11", 1'b0);

      pool_commit(40);
      expect_watermark("POOL_SIZE[0] raised to 40", 1'b0);
      pool_commit(11);
      expect_watermark("POOL_SIZE[0] lowered to 11, equal to POOL_USED[0]", 1'b1);
      pool_commit(40);
      pool_commit(5);
      expect_watermark("POOL_SIZE[0] lowered to 5, below POOL_USED[0]", 1'b1);

      // the held packets leave
      pool_commit(32'h3000);
      env.firmware.set_eclass(0, 0, held_queue, 1);
      env.firmware.commit();
      env.finish_traffic();
    endtask
  endclass

  // Packets with two or three sideband errors are counted once, by the first
  // of length, port and multicast group, and set only that cause. The
  // counters are judged by the model.
  class test_sideband_errors_once extends sht_mcast_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic send_bad(int port, int length, bit empty_group);
      sht_packet p = env.make(port, 1, 20, length);
      if (empty_group) begin
        p.mcast = 1'b1;
        p.group = 8'd9;
      end
      if (length < 64) p.set_length(length);
      env.send(p);
    endtask

    task automatic expect_causes(string what, bit [2:0] causes);
      bit [31:0] value;
      env.settle(100);
      env.apb.read(REG_IRQ_STATUS, value);
      $display("%s: IRQ_STATUS 0x%03h", what, value[10:0]);
      tb_check(value[3:1] == causes, $sformatf(
               "%s: IRQ_STATUS LEN_ERR, QID_ERR, MCAST_DISCARD %b%b%b, %b%b%b expected", what,
               value[1], value[2], value[3], causes[0], causes[1], causes[2]));
      env.check_counters(what);
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
    endtask

    virtual task body();
      setup_standard(4000);
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);

      send_bad(6, 30, 1'b0);
      send_bad(7, 10000, 1'b1);
      send_bad(2, 20, 1'b1);
      expect_causes("length error with a port or group error", 3'b001);
      send_bad(6, 200, 1'b1);
      send_bad(7, 64, 1'b1);
      expect_causes("port error with an empty group", 3'b010);
      send_bad(3, 200, 1'b1);
      expect_causes("empty group alone", 3'b100);
      env.finish_traffic();
    endtask
  endclass

  function automatic sht_test create_timing_test(string name, sht_env env);
    test_reset_outputs reset_outputs;
    test_commit_decision_cycle commit_decision_cycle;
    test_mcast_rate_launch mcast_rate_launch;
    test_commit_done_timing commit_done_timing;
    test_xoff_lossless_commit xoff_lossless_commit;
    test_watermark_commit watermark_commit;
    test_sideband_errors_once sideband_errors_once;
    case (name)
      "watermark_commit": begin
        watermark_commit = new(name, env);
        return watermark_commit;
      end
      "sideband_errors_once": begin
        sideband_errors_once = new(name, env);
        return sideband_errors_once;
      end
      "commit_done_timing": begin
        commit_done_timing = new(name, env);
        return commit_done_timing;
      end
      "xoff_lossless_commit": begin
        xoff_lossless_commit = new(name, env);
        return xoff_lossless_commit;
      end
      "reset_outputs": begin
        reset_outputs = new(name, env);
        return reset_outputs;
      end
      "commit_decision_cycle": begin
        commit_decision_cycle = new(name, env);
        return commit_decision_cycle;
      end
      "mcast_rate_launch": begin
        mcast_rate_launch = new(name, env);
        return mcast_rate_launch;
      end
      default: return null;
    endcase
  endfunction

endpackage
