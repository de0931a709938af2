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

package sht_tb_adm_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;
  import sht_tb_mig_pkg::*;

  // timing figures of the specification, kept apart from the design's package
  localparam int SPEC_ADM_LAT = 4;
  localparam int SPEC_XOFF_LAT_MAX = 8;
  localparam int SPEC_REL_LAT_MAX = 8;
  localparam int SPEC_LAUNCH_EG_MIN = 9;
  localparam int SPEC_UCAST_DEC_OFFSET = 1;
  localparam int SPEC_MCAST_DEC_OFFSET = 2;
  localparam int SPEC_FIRST_DEC_MAX = 8;
  localparam int SPEC_INTERNAL_RESPONSE = 16;
  localparam int CREDIT_MARGIN = 2;
  localparam int NEVER = 1 << 30;

  localparam bit [19:0] REG_MCAST = 20'h3_0000;

  // headroom in cells for a port rate and a MAC pause delay in cycles
  function automatic int spec_headroom(real port_gbps, int pause_cycles);
    real seconds = real'(pause_cycles + SPEC_INTERNAL_RESPONSE) / CLOCK_HZ;
    real bytes = port_gbps * 1.0e9 / 8.0 * seconds;
    return 2 * int'($ceil(bytes / 85.0)) + 2 * 144;
  endfunction

  // dynamic threshold with the shift semantics of the decision rules, every
  // ALPHA from -8 to 7 taken as it is
  function automatic longint spec_threshold(longint pool_size, longint pool_used, int alpha);
    longint free_cells = pool_size - pool_used;
    if (free_cells < 0) free_cells = 0;
    return alpha >= 0 ? free_cells << alpha : free_cells >> -alpha;
  endfunction

  // steady level of queues congested together in one pool: the highest whole
  // number of packets that a queue regains under rules 4 and 5 after one of
  // its packets leaves while the others hold that level
  function automatic int steady_level(int pool_size, int queues, int alpha, int cells_per_packet);
    int level = 0;
    for (int next = cells_per_packet; next <= pool_size; next += cells_per_packet) begin
      longint used_before = longint'(queues) * next - cells_per_packet;
      if (used_before + cells_per_packet > pool_size) break;
      if (next > spec_threshold(pool_size, used_before, alpha)) break;
      level = next;
    end
    return level;
  endfunction

  // lower and upper bounds of a counter over a span of cycles, built from
  // changes each known to fall somewhere in a window of cycles
  class sht_adm_bounds;
    longint origin;
    int span;
    int high_delta[];
    int low_delta[];
    int high[];
    int low[];

    function new(longint from, longint to);
      origin = from;
      span = int'(to - from) + 1;
      high_delta = new[span + 1];
      low_delta = new[span + 1];
    endfunction

    function int slot(longint when);
      if (when < origin) return 0;
      if (when - origin > span) return span;
      return int'(when - origin);
    endfunction

    function void add(longint early, longint late, int amount);
      if (late < early) late = early;
      if (amount >= 0) begin
        high_delta[slot(early)] += amount;
        low_delta[slot(late)] += amount;
      end else begin
        high_delta[slot(late)] += amount;
        low_delta[slot(early)] += amount;
      end
    endfunction

    function void finish();
      int running_high = 0;
      int running_low = 0;
      high = new[span];
      low  = new[span];
      for (int i = 0; i < span; i++) begin
        running_high += high_delta[i];
        running_low += low_delta[i];
        high[i] = running_high;
        low[i]  = running_low;
      end
    endfunction

    function int highest(longint from, longint to);
      int best = -NEVER;
      for (longint t = from; t <= to; t++) begin
        int i = slot(t);
        if (i < span && high[i] > best) best = high[i];
      end
      return best;
    endfunction
  endclass

  // egress starts, credit pulses and XOFF edges as seen at the ports
  class sht_adm_monitor;
    virtual sht_eg_if vif;
    sht_ledger ledger;
    sht_firmware firmware;
    bit open[6];
    longint pulses[6][$];
    int started_id[6][$];
    int started_queue[6][$];
    longint egress_first[longint];
    longint launch_floor[longint];
    longint edges[48][$];
    bit [47:0] previous_xoff;

    function new(virtual sht_eg_if bus, sht_ledger packets, sht_firmware registers);
      vif = bus;
      ledger = packets;
      firmware = registers;
    endfunction

    static function longint key(int unsigned id, int qid);
      return longint'(id) * 1024 + qid;
    endfunction

    task automatic run();
      previous_xoff = vif.pfc_xoff;
      forever begin
        @(posedge vif.clk);
        for (int p = 0; p < 6; p++) if (vif.credit_return[p] === 1'b1) pulses[p].push_back(cycle);
        for (int k = 0; k < 48; k++)
        if (vif.pfc_xoff[k] !== previous_xoff[k])
          edges[k].push_back(cycle * 2 + longint'(vif.pfc_xoff[k] === 1'b1));
        previous_xoff = vif.pfc_xoff;
        if (vif.tvalid === 1'b1 && vif.tready === 1'b1 && vif.tdest < 6) begin
          int port = vif.tdest;
          if (!open[port]) begin
            int unsigned id = vif.tdata[63:32];
            int qid = vif.tuser[9:0];
            started_id[port].push_back(id);
            started_queue[port].push_back(qid);
            if (!egress_first.exists(key(id, qid))) egress_first[key(id, qid)] = cycle;
            open[port] = 1;
          end
          if (vif.tlast) open[port] = 0;
        end
      end
    endtask

    // a launch needs the port's credit to cover the beats of every packet
    // launched to the port up to it, so it comes no earlier than the credit
    // pulse that completes that sum
    function void finish();
      for (int p = 0; p < 6; p++) begin
        longint beats = 0;
        for (int j = 0; j < started_id[p].size(); j++) begin
          longint need;
          longint floor_cycle = 0;
          int unsigned id = started_id[p][j];
          if (ledger.sent.exists(id)) beats += ledger.sent[id].beats;
          need = beats - firmware.credit_init[p];
          if (need > 0 && need <= pulses[p].size()) floor_cycle = pulses[p][need-1] - CREDIT_MARGIN;
          launch_floor[key(id, started_queue[p][j])] = floor_cycle;
        end
      end
    endfunction
  endclass

  // a packet as sent, with the queue of each copy
  class sht_adm_record;
    sht_packet packet;
    int queues[$];
    int decision_slack;

    function int cells();
      return (packet.length + 63) / 64;
    endfunction

    // earliest and latest decision cycles; the packets ahead can hold the first
    // decision back to SPEC_FIRST_DEC_MAX cycles after the first beat
    function longint decision(int copy);
      if (!packet.mcast) return packet.first_cycle + SPEC_UCAST_DEC_OFFSET;
      return packet.first_cycle + SPEC_MCAST_DEC_OFFSET + copy;
    endfunction

    function longint decision_latest(int copy);
      return packet.first_cycle + SPEC_FIRST_DEC_MAX + copy + decision_slack;
    endfunction
  endclass

  class sht_adm_test extends sht_mig_test;
    sht_adm_monitor monitor;
    sht_adm_record records[$];
    int group_queues[256][$];
    bit multicast = 1;
    int decision_slack;
    int peer_pause_cycles = 575;
    bit [47:0] xoff_history[1024];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout   = 3_000_000;
      multicast = !$test$plusargs("NO_MCAST");
    endfunction

    task automatic start_monitor();
      monitor = new(env.eg_vif, env.ledger, env.firmware);
      fork
        monitor.run();
      join_none
    endtask

    // through the firmware view, so the DRAM decoder knows the members
    task automatic write_group(int group, int queues[$]);
      env.firmware.set_group(group, queues);
      group_queues[group] = queues;
    endtask

    function void note(sht_packet p, int queues[$]);
      sht_adm_record r = new();
      r.packet = p;
      r.queues = queues;
      r.decision_slack = decision_slack;
      records.push_back(r);
    endfunction

    task automatic send_unicast(int port, int prio, int qid, int length);
      sht_packet p = env.make(port, prio, qid, length);
      int queues[$] = '{qid};
      note(p, queues);
      env.send(p);
    endtask

    // the sideband queue is the group's first member; with +NO_MCAST nothing is sent
    task automatic send_multicast(int port, int prio, int group, int length);
      sht_packet p;
      if (!multicast) return;
      p = env.make(port, prio, group_queues[group][0], length);
      p.mcast = 1'b1;
      p.group = 8'(group);
      note(p, group_queues[group]);
      env.send(p);
    endtask

    function bit seen(sht_adm_record r, int copy);
      return monitor.egress_first.exists(sht_adm_monitor::key(r.packet.id, r.queues[copy]));
    endfunction

    // window of the release made by the launch of one copy
    function void copy_release(sht_adm_record r, int copy, output longint early,
                               output longint late);
      longint k = sht_adm_monitor::key(r.packet.id, r.queues[copy]);
      early = r.packet.last_cycle + 1;
      if (monitor.launch_floor.exists(k) && monitor.launch_floor[k] > early)
        early = monitor.launch_floor[k];
      late = monitor.egress_first[k] - SPEC_LAUNCH_EG_MIN + SPEC_REL_LAT_MAX;
      if (early > late) early = late;
    endfunction

    // class usage S + H: one charge per packet at its first admitted copy,
    // one release at the launch of its last copy
    function void add_class_usage(sht_adm_bounds usage, sht_adm_record r);
      int first = -1;
      longint early = 0;
      longint late = 0;
      foreach (r.queues[i]) begin
        longint copy_early, copy_late;
        if (!seen(r, i)) continue;
        if (first < 0) first = i;
        copy_release(r, i, copy_early, copy_late);
        if (copy_early > early) early = copy_early;
        if (copy_late > late) late = copy_late;
      end
      if (first < 0) return;
      usage.add(r.decision(first), r.decision_latest(first) + SPEC_ADM_LAT, r.cells());
      usage.add(early, late, -r.cells());
    endfunction

    // per-copy charge of a queue or pool counter, whatever the copy was charged to
    function void add_copy_usage(sht_adm_bounds usage, sht_adm_record r, int copy);
      longint early, late;
      if (!seen(r, copy)) return;
      copy_release(r, copy, early, late);
      usage.add(r.decision(copy), r.decision_latest(copy) + SPEC_ADM_LAT, r.cells());
      usage.add(early, late, -r.cells());
    endfunction

    // XOFF follows S_k >= XOFF and S_k < XON. With the pool never full,
    // headroom is charged only while S_k >= XOFF and S_k cannot fall while
    // headroom is held, so S_k >= XOFF exactly when S_k + H_k >= XOFF, and
    // S_k < XON exactly when S_k + H_k < XON.
    function void check_xoff(int k, sht_adm_bounds usage, int xoff, int xon, ref int rises,
                             ref int falls, ref int worst_rise, ref int worst_fall);
      int span = usage.span;
      bit level[] = new[span];
      int next_high[] = new[span + 1];
      int next_low[] = new[span + 1];
      int next_edge = 0;
      bit current = 0;
      bit in_rise = 0;
      bit in_fall = 0;
      int rise_from = 0;
      int rise_failed = -1;
      int fall_from = 0;
      int fall_failed = -1;

      for (int i = 0; i < span; i++) begin
        while (next_edge < monitor.edges[k].size() && (monitor.edges[k][next_edge] >> 1) <= usage.origin + i)
        begin
          current = monitor.edges[k][next_edge][0];
          next_edge++;
        end
        level[i] = current;
      end
      next_high[span] = NEVER;
      next_low[span]  = NEVER;
      for (int i = span - 1; i >= 0; i--) begin
        next_high[i] = level[i] ? i : next_high[i+1];
        next_low[i]  = level[i] ? next_low[i+1] : i;
      end

      // every certain crossing is followed within XOFF_LAT_MAX
      for (int i = 0; i + SPEC_XOFF_LAT_MAX < span; i++) begin
        bit must_rise = usage.low[i] >= xoff;
        bit must_fall = usage.high[i] < xon;
        if (must_rise && !in_rise) begin
          in_rise = 1;
          rise_from = i;
          rise_failed = -1;
          rises++;
          if (next_high[i] - i > worst_rise) worst_rise = next_high[i] - i;
        end
        if (must_rise && next_high[i] > i + SPEC_XOFF_LAT_MAX && rise_failed < 0) rise_failed = i;
        if ((!must_rise || i + SPEC_XOFF_LAT_MAX + 1 == span) && in_rise) begin
          in_rise = 0;
          tb_check(rise_failed < 0, $sformatf(
                   "class %0d: usage at least XOFF %0d from cycle %0d, o_pfc_xoff low at %0d",
                   k,
                   xoff,
                   usage.origin + rise_from,
                   usage.origin + rise_failed + SPEC_XOFF_LAT_MAX
                   ));
        end
        if (must_fall && !in_fall && i > 0 && usage.high[i-1] >= xon) begin
          in_fall = 1;
          fall_from = i;
          fall_failed = -1;
          falls++;
          if (next_low[i] - i > worst_fall) worst_fall = next_low[i] - i;
        end
        if (in_fall && must_fall && next_low[i] > i + SPEC_XOFF_LAT_MAX && fall_failed < 0)
          fall_failed = i;
        if ((!must_fall || i + SPEC_XOFF_LAT_MAX + 1 == span) && in_fall) begin
          in_fall = 0;
          tb_check(fall_failed < 0, $sformatf(
                   "class %0d: usage below XON %0d from cycle %0d, o_pfc_xoff high at %0d",
                   k,
                   xon,
                   usage.origin + fall_from,
                   usage.origin + fall_failed + SPEC_XOFF_LAT_MAX
                   ));
        end
      end

      // every edge has a crossing within XOFF_LAT_MAX before it
      for (int i = 1; i < span; i++) begin
        if (level[i] == level[i-1]) continue;
        begin
          bit cause = 0;
          for (int s = i - SPEC_XOFF_LAT_MAX - 1; s <= i; s++) begin
            if (s < 0) continue;
            if (level[i] && usage.high[s] >= xoff) cause = 1;
            if (!level[i] && usage.low[s] < xon) cause = 1;
          end
          tb_check(cause, $sformatf(
                   "class %0d: o_pfc_xoff %s at cycle %0d with usage between %0d and %0d",
                   k,
                   level[i] ? "rose" : "fell",
                   usage.origin + i,
                   usage.low[i],
                   usage.high[i]
                   ));
        end
      end
    endfunction

    // o_pfc_xoff as the peers saw it, kept for up to 1,023 cycles
    task automatic record_xoff(longint stop);
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        xoff_history[cycle%1024] = env.eg_vif.pfc_xoff;
      end
    endtask

    // Lossless peers at line rate. A peer stops one pause delay after its
    // class's XOFF, and no peer sends while the ingress stream still holds a
    // packet, as a MAC held by back-pressure would not.
    task automatic lossless_peers(int ports[$], int prio, int groups[$], int length, longint stop);
      real tokens[6] = '{0.0, 0.0, 0.0, 0.0, 0.0, 0.0};
      real need = real'(length + WIRE_OVERHEAD);
      int turn = 0;
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        foreach (ports[i]) begin
          int port = ports[i];
          bit paused = cycle >= peer_pause_cycles &&
              xoff_history[(cycle-peer_pause_cycles)%1024][port*8+prio];
          tokens[port] += env.egress.mac[port].bytes_per_cycle;
          if (paused) tokens[port] = 0.0;
          if (tokens[port] > need) tokens[port] = need;
        end
        if (env.ingress.pending() > 0) continue;
        for (int j = 0; j < ports.size(); j++) begin
          int port = ports[(turn+j)%ports.size()];
          if (tokens[port] < need) continue;
          tokens[port] -= need;
          send_multicast(port, prio, groups[$urandom_range(groups.size()-1)], length);
          turn = (turn + j + 1) % ports.size();
          break;
        end
      end
    endtask

    // clear-on-read, so every value read is also handed to the counter checker
    task automatic read_lossless_drops(ref int total);
      bit [31:0] value;
      env.apb.read(REG_LOSSLESS_DROP_CNT, value);
      env.counters.lossless_drop_read += value;
      total += value;
    endtask

    // every copy of the class's packets left on the egress stream
    function int lossless_copies_lost(int ports[$], int prio, ref int copies);
      int lost = 0;
      foreach (records[r]) begin
        sht_adm_record rec = records[r];
        bit sender = 0;
        foreach (ports[p]) if (rec.packet.port == ports[p]) sender = 1;
        if (rec.packet.prio != prio || !sender) continue;
        foreach (rec.queues[i]) begin
          copies++;
          if (seen(rec, i)) continue;
          lost++;
          if (lost <= 8)
            tb_error(
                $sformatf(
                "lossless copy to queue %0d of packet %0d never left", rec.queues[i], rec.packet.id
                ));
        end
      end
      return lost;
    endfunction

    // XOFF of one class against the class usage bounded from the packets sent
    function void check_class_xoff(int port, int prio, int xoff, int xon, longint from,
                                   ref int rises, ref int falls, ref int worst_rise,
                                   ref int worst_fall);
      sht_adm_bounds usage = new(from, cycle);
      foreach (records[r])
      if (records[r].packet.port == port && records[r].packet.prio == prio)
        add_class_usage(usage, records[r]);
      usage.finish();
      check_xoff(port * 8 + prio, usage, xoff, xon, rises, falls, worst_rise, worst_fall);
    endfunction

    // packets of a paced stream at gbps on the wire
    task automatic paced(int port, int prio, int queues[$], real gbps, longint cycles,
                         int min_length, int max_length);
      real tokens = 0.0;
      longint stop = cycle + cycles;
      int length = $urandom_range(max_length, min_length);
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        tokens += bytes_per_cycle(gbps);
        if (tokens >= real'(length + WIRE_OVERHEAD)) begin
          tokens -= real'(length + WIRE_OVERHEAD);
          send_unicast(port < 0 ? $urandom_range(5) : port, prio < 0 ? $urandom_range(5) : prio,
                       queues[$urandom_range(queues.size()-1)], length);
          length = $urandom_range(max_length, min_length);
        end
      end
    endtask
  endclass

  class test_dt_settle extends sht_test;
    int pool_size = 8192;
    int length = 256;
    int samples = 48;
    bit feeding = 1;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic read_onchip(int q, output int cells);
      bit [31:0] value;
      env.apb.read(REG_QSTAT + 20'(16 * q), value);
      cells = value[16:0];
    endtask

    // each queue's own port, fed at four times its line rate
    task automatic feed(int qid, int port);
      real tokens = 0.0;
      real rate = 4.0 * env.egress.mac[port].bytes_per_cycle;
      while (feeding) begin
        @(negedge env.ctl.clk);
        tokens += rate;
        if (tokens >= real'(length + WIRE_OVERHEAD)) begin
          tokens -= real'(length + WIRE_OVERHEAD);
          env.send(env.make(port, 0, qid, length));
        end
      end
    endtask

    // settled when no queue has moved by more than 1% of the pool over eight samples
    task automatic wait_settled(int queues[$], int alpha);
      int history[4][$];
      longint begin_cycle = cycle;
      bit settled = 0;
      while (!settled && cycle - begin_cycle < 200_000) begin
        env.wait_cycles(256);
        settled = cycle - begin_cycle >= 3000;
        foreach (queues[i]) begin
          int cells;
          int low = NEVER;
          int high = -NEVER;
          read_onchip(queues[i], cells);
          history[i].push_back(cells);
          if (history[i].size() > 8) void'(history[i].pop_front());
          if (history[i].size() < 8) settled = 0;
          for (int j = 0; j < history[i].size(); j++) begin
            if (history[i][j] < low) low = history[i][j];
            if (history[i][j] > high) high = history[i][j];
          end
          if (100 * (high - low) > pool_size) settled = 0;
        end
      end
      tb_check(settled, $sformatf(
               "alpha %0d, %0d queues: occupancy still moving %0d cycles after the commit",
               alpha,
               queues.size(),
               cycle - begin_cycle
               ));
      $display("dt_settle alpha %0d, %0d queues: settled %0d cycles after the commit", alpha,
               queues.size(), cycle - begin_cycle);
    endtask

    task automatic measure(int queues[$], int alpha);
      int cells_per_packet = (length + 63) / 64;
      int expected = steady_level(pool_size, queues.size(), alpha, cells_per_packet);
      real a = alpha >= 0 ? real'(1 << alpha) : 1.0 / real'(1 << -alpha);
      real formula = a * pool_size / (1.0 + queues.size() * a);
      int tolerance = pool_size / 100;
      int low[$];
      int high[$];
      longint sum[$];
      longint pool_sum = 0;
      int pool_low = NEVER;
      int pool_high = -NEVER;
      foreach (queues[i]) begin
        low.push_back(NEVER);
        high.push_back(-NEVER);
        sum.push_back(0);
      end
      for (int s = 0; s < samples; s++) begin
        bit [31:0] value;
        int used;
        env.wait_cycles($urandom_range(20, 80));
        foreach (queues[i]) begin
          int cells;
          read_onchip(queues[i], cells);
          sum[i] += cells;
          if (cells < low[i]) low[i] = cells;
          if (cells > high[i]) high[i] = cells;
          tb_check(cells >= expected - tolerance && cells <= expected + tolerance, $sformatf(
                   "alpha %0d, %0d queues: queue %0d holds %0d cells, steady state %0d +- %0d",
                   alpha,
                   queues.size(),
                   queues[i],
                   cells,
                   expected,
                   tolerance
                   ));
        end
        env.apb.read(REG_POOL_USED, value);
        used = int'(value[16:0]);
        pool_sum += used;
        if (used < pool_low) pool_low = used;
        if (used > pool_high) pool_high = used;
        tb_check(
            used >= queues.size() * (expected - tolerance) &&
                used <= queues.size() * (expected + tolerance),
            $sformatf(
            "alpha %0d, %0d queues: POOL_USED %0d, steady state %0d",
            alpha,
            queues.size(),
            used,
            queues.size() * expected
            ));
      end
      foreach (queues[i])
        $display(
            "dt_settle alpha %0d, %0d queues: queue %0d min %0d mean %0.1f max %0d, expected %0d (formula %0.1f, tolerance %0d)",
            alpha,
            queues.size(),
            queues[i],
            low[i],
            real'(sum[i]) / samples,
            high[i],
            expected,
            formula,
            tolerance
        );
      $display(
          "dt_settle alpha %0d, %0d queues: POOL_USED min %0d mean %0.1f max %0d, expected %0d",
          alpha, queues.size(), pool_low, real'(pool_sum) / samples, pool_high,
          queues.size() * expected);
    endtask

    virtual task body();
      int counts[3] = '{1, 2, 4};
      int alphas[4] = '{-2, 0, 2, 3};
      int queues[$];
      void'($value$plusargs("POOL_CELLS=%d", pool_size));
      env.firmware.standard_setup(4000);
      env.firmware.set_global(1'b1, 1'b0);
      env.firmware.set_pool(0, pool_size);
      env.firmware.commit();

      // queues added one port at a time; alpha runs up, then down, then up
      // again, so queues drain little between the points
      foreach (counts[c]) begin
        while (queues.size() < counts[c]) begin
          automatic int port = queues.size();
          queues.push_back(port * 64);
          fork
            feed(port * 64, port);
          join_none
        end
        for (int j = 0; j < 4; j++) begin
          int alpha = alphas[c%2==0?j : 3-j];
          foreach (queues[i]) env.firmware.set_queue(queues[i], 0, 0, alpha);
          env.firmware.commit();
          wait_settled(queues, alpha);
          measure(queues, alpha);
        end
      end
      feeding = 0;
      env.wait_cycles(10);
      env.finish_traffic();
      tb_check(sht_model_stat(STAT_DROP_REASON + 3) > 0, "no threshold drop was exercised");
    endtask
  endclass

  // Dynamic thresholds over the whole ALPHA field, on a lone queue outside
  // every class range, so nothing leaves and each level is exact. The pool
  // gives the queue 200 free cells and one-cell packets arrive until they are
  // dropped; the queue stops at the highest n with n <= T for the free space
  // before its last packet (189 cells for ALPHA 4, none for -8).
  class test_dt_alpha_range extends sht_test;
    int free_cells = 200;
    int offered = 230;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int alphas[$] = '{4, 5, 6, 7, -7, -8, 3, -6, 0};
      int held = 0;
      int next_queue = 16;
      env.firmware.set_global(1'b1, 1'b0);
      foreach (alphas[i]) begin
        bit [31:0] onchip;
        bit [31:0] drops;
        int q = next_queue++;
        int expected = steady_level(free_cells, 1, alphas[i], 1);
        env.firmware.set_pool(0, free_cells + held);
        env.firmware.set_queue(q, 0, 0, alphas[i]);
        env.firmware.commit();
        for (int n = 0; n < offered; n++) env.send(env.make(0, 0, q, 64));
        env.settle(50);
        sht_model_quiescent(cycle);
        env.apb.read(REG_QSTAT + 20'(16 * q), onchip);
        env.apb.read(REG_STATS + 20'(32 * q + 16), drops);
        $display("ALPHA %0d (field %0d): queue %0d holds %0d cells with %0d drops, expected %0d cells (model %0d)",
                 alphas[i], alphas[i] & 15, q, onchip, drops, expected,
                 sht_model_counter(CNT_ONCHIP, q));
        tb_check(sht_model_counter(CNT_ONCHIP, q) == expected, $sformatf(
                 "ALPHA %0d: the model fills queue %0d to %0d cells, the decision rules give %0d",
                 alphas[i], q, sht_model_counter(CNT_ONCHIP, q), expected));
        tb_check(onchip == 32'(expected) && drops == 32'(offered - expected), $sformatf(
                 "ALPHA %0d (field %0d) with %0d free cells: queue %0d holds %0d cells with %0d drops, %0d cells and %0d drops expected",
                 alphas[i], alphas[i] & 15, free_cells, q, onchip, drops, expected,
                 offered - expected));
        env.counters.check($sformatf("ALPHA %0d", alphas[i]), '{q});
        held += int'(onchip);
      end

      // the held packets leave, and the model sees each of them on egress
      env.firmware.set_global(1'b0, 1'b0);
      env.firmware.set_pool(0, 32'h3000);
      env.firmware.set_eclass(0, 0, 16, next_queue - 16);
      env.firmware.commit();
      env.finish_traffic();
    endtask
  endclass

  class test_guarantee_under_aggressor_mcast_spill extends sht_adm_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    // 1,500-byte packets at three times the port's line rate to one queue per class
    task automatic flood(int port);
      int queues[$];
      for (int c = 0; c < 8; c++) queues.push_back(port * 64 + c * 8 + $urandom_range(6));
      paced(-1, -1, queues, 3.0 * port_rate_gbps(port), 40000, 1500, 1500);
    endtask

    virtual task body();
      int guarded = 3;
      int guarantee = 300;
      int spill_set[$] = '{320, 321};
      int spilling_seen = 0;
      int guarded_copies = 0;
      int guarded_drops = 0;
      int ambiguous_drops = 0;
      int worst_guarded = 0;
      longint traffic_start;
      longint stop;
      sht_adm_bounds minimum;

      // spill on two queues of port 5, fed from priority 6 in pool 2
      setup_spill(spill_set, 64, 32, 96);
      env.firmware.set_global(1'b1, 1'b0);
      env.firmware.set_pool(0, 6000);
      env.firmware.set_prio_pool(6, 2);
      for (int p = 1; p < 5; p++)
        for (int c = 0; c < 8; c++)
          for (int i = 0; i < 8; i++) env.firmware.set_queue(p * 64 + c * 8 + i, 0, 0, 3);
      env.firmware.set_queue(guarded, guarantee, 0, -6);

      // groups with aggressor queues, the guarded queue and a spilling queue
      write_group(1, '{64, 128, guarded});
      write_group(2, '{192, 321, 256});
      write_group(3, '{72, guarded});
      env.firmware.commit();
      start_monitor();

      // a QSTAT poll may hold a copy's decision slot for a cycle
      decision_slack = 4;
      traffic_start = cycle;
      stop = cycle + 40000;
      fork
        flood(1);
        flood(2);
        flood(3);
        flood(4);
        paced(-1, 6, spill_set, 20.0, 40000, 64, 1500);
        // bursts of about 200 cells keep the guarded queue well into its minimum
        while (cycle < stop - 8000) begin
          env.wait_cycles(8000);
          for (int i = 0; i < 25; i++)
          send_unicast($urandom_range(5), $urandom_range(5), guarded, 512);
        end
        while (cycle < stop) begin
          // about 60% of port 0 for the guarded queue, copies included
          env.wait_cycles($urandom_range(60, 120));
          send_unicast($urandom_range(5), $urandom_range(5), guarded, $urandom_range(64, 512));
          if ($urandom_range(9) == 0)
            send_multicast($urandom_range(5), $urandom_range(5), $urandom_range(1, 3),
                           $urandom_range(64, 512));
        end
        while (cycle < stop) begin
          int state;
          int in_dram;
          env.wait_cycles(500);
          foreach (spill_set[i]) begin
            read_state(spill_set[i], state, in_dram);
            if (state == 1) spilling_seen++;
          end
        end
      join
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("after the flood");
      finish_migration();
      monitor.finish();

      // M_q of the guarded queue, counting every admitted copy as charged to it
      minimum = new(traffic_start, cycle);
      foreach (records[r])
        foreach (records[r].queues[i])
          if (records[r].queues[i] == guarded) add_copy_usage(minimum, records[r], i);
      minimum.finish();
      foreach (records[r])
        foreach (records[r].queues[i]) begin
          sht_adm_record rec = records[r];
          int bound;
          if (rec.queues[i] != guarded) continue;
          guarded_copies++;
          bound = minimum.highest(rec.decision(i) - 1, rec.decision_latest(i) - 1);
          if (seen(rec, i)) begin
            if (bound > worst_guarded) worst_guarded = bound;
            continue;
          end
          guarded_drops++;
          if (bound >= guarantee) ambiguous_drops++;
          tb_check(bound >= guarantee, $sformatf(
                   "guarded queue dropped copy %0d of packet %0d at cycle %0d with M_q at most %0d of %0d",
                   i,
                   rec.packet.id,
                   rec.decision(
                       i
                   ),
                   bound,
                   guarantee
                   ));
        end
      $display(
          "guarantee: %0d copies to queue %0d, %0d dropped (%0d with M_q possibly at its minimum), M_q at most %0d of %0d at an admission",
          guarded_copies, guarded, guarded_drops, ambiguous_drops, worst_guarded, guarantee);
      tb_check(guarded_drops == 0, $sformatf("guarded queue lost %0d copies", guarded_drops));
      tb_check(sht_model_counter(CNT_STATS_DROPS, guarded) == 0, $sformatf(
               "the model dropped %0d copies of the guarded queue",
               sht_model_counter(
                   CNT_STATS_DROPS, guarded
               )
               ));
      tb_check(sht_model_stat(STAT_DROP_REASON + 2) > 0, "the aggressors never filled the pool");
      tb_check(spilling_seen > 0, "no spill queue was seen SPILLING during the flood");
      expect_spill("flood");
      $display("spill: %0d polls found a queue SPILLING, %0d packets written to DRAM",
               spilling_seen, env.dram.packets_spilled);
    endtask
  endclass

  class test_incast_lossless_mcast_spill extends sht_adm_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    int prio = 3;
    int xoff_cells = 200;
    int xon_cells = 150;
    int pause_cycles = 575;
    int lossless_pool = 16000;

    // port 0 held: lossless copies charge the class once per packet and the
    // pool once per copy, and copies sent on other ports release nothing
    task automatic charge_once();
      int k = 1 * 8 + prio;
      int class_cells = 0;
      int pool_cells = 0;
      int queues[$] = '{0, 1, 3};
      bit [31:0] value;
      env.block_port(0);
      for (int i = 0; i < 6; i++) begin
        int length = $urandom_range(64, 700);
        int cells = (length + 63) / 64;
        int group = i % 2 == 0 ? 1 : 3;
        class_cells += cells;
        if (multicast) begin
          send_multicast(1, prio, group, length);
          pool_cells += group == 1 ? 2 * cells : cells;
        end else begin
          send_unicast(1, prio, group == 1 ? 0 : 3, length);
          pool_cells += cells;
        end
      end
      env.settle(200);
      env.apb.read(REG_ICLASS + 20'(16 * k + 12), value);
      tb_check(32'(value[15:0]) + 32'(value[31:16]) == class_cells && value[31:16] == 0, $sformatf(
               "class %0d with its copies held: shared %0d, headroom %0d, sent %0d cells",
               k,
               value[15:0],
               value[31:16],
               class_cells
               ));
      env.apb.read(REG_POOL_USED + 20'(4 * 1), value);
      tb_check(
          value == pool_cells, $sformatf(
          "pool 1 with the copies held: POOL_USED %0d, %0d cells of copies held", value, pool_cells
          ));
      $display("charge once: class %0d holds %0d cells, pool 1 holds %0d for the copies", k,
               class_cells, pool_cells);
      env.check_counters("lossless copies held", queues);
      env.unblock_port(0);
      env.settle();
    endtask

    virtual task body();
      int spill_set[$] = '{320, 321};
      int incast_queues[$] = '{0, 1, 2, 3};
      bit [47:0] history[1024];
      longint traffic_start;
      longint stop;
      longint spilled_before;
      int rises = 0;
      int falls = 0;
      int worst_rise = 0;
      int worst_fall = 0;
      int lost = 0;
      int copies = 0;
      sht_adm_bounds pool_bound;
      void'($value$plusargs("PAUSE_CYCLES=%d", pause_cycles));

      // lossy spill on port 5 from ingress port 0, priority 0
      setup_spill(spill_set, 32, 16, 64);
      env.firmware.set_pool(0, 20000);
      env.firmware.set_prio_pool(prio, 1);
      env.firmware.set_pool(1, lossless_pool);
      for (int port = 1; port < 6; port++) begin
        env.firmware.set_class_mode(port, 8'(1 << prio));
        env.firmware.set_iclass(port * 8 + prio, xoff_cells, xon_cells, spec_headroom(
                                port_rate_gbps(port), pause_cycles));
      end
      write_group(1, '{0, 1});
      write_group(3, '{3, 136, 200});
      env.firmware.commit();
      start_monitor();
      charge_once();

      // the peers stop sending a class one pause delay after its XOFF
      foreach (history[i]) history[i] = '0;
      traffic_start = cycle;
      spilled_before = env.dram.packets_spilled;
      stop = cycle + 40000;
      fork
        while (cycle < stop + 2000) begin
          @(negedge env.ctl.clk);
          history[cycle%1024] = env.eg_vif.pfc_xoff;
        end
        paced(0, 0, spill_set, 20.0, 40000, 64, 1500);
        begin
          int sizes[$] = '{64, 65, 65, 65, 66, 129, 1500};
          real tokens[6] = '{0.0, 0.0, 0.0, 0.0, 0.0, 0.0};
          int next_length[6];
          foreach (next_length[p]) next_length[p] = sizes[$urandom_range(sizes.size()-1)];
          while (cycle < stop) begin
            @(negedge env.ctl.clk);
            for (int port = 1; port < 6; port++) begin
              bit paused = history[(cycle-pause_cycles)%1024][port*8+prio];
              tokens[port] += env.egress.mac[port].bytes_per_cycle;
              if (paused) tokens[port] = 0.0;
              else if (tokens[port] >= real'(next_length[port] + WIRE_OVERHEAD)) begin
                tokens[port] -= real'(next_length[port] + WIRE_OVERHEAD);
                if (multicast && $urandom_range(3) == 0)
                  send_multicast(port, prio, $urandom_range(1) ? 1 : 3, next_length[port]);
                else send_unicast(port, prio, incast_queues[$urandom_range(3)], next_length[port]);
                next_length[port] = sizes[$urandom_range(sizes.size()-1)];
              end
            end
          end
        end
      join
      tb_check(env.dram.packets_spilled > spilled_before,
               "no lossy packet was written to DRAM during the incast");
      $display("incast: %0d lossy packets written to DRAM during the incast",
               env.dram.packets_spilled - spilled_before);
      env.settle(DRAIN_IDLE_CYCLES, MIG_SETTLE_LIMIT);
      env.check_counters("after the incast", incast_queues);
      finish_migration();
      monitor.finish();

      // every lossless copy left
      foreach (records[r])
        if (records[r].packet.prio == prio && records[r].packet.port > 0)
          foreach (records[r].queues[i]) begin
            copies++;
            if (!seen(records[r], i)) begin
              lost++;
              tb_error($sformatf(
                       "lossless copy to queue %0d of packet %0d never left",
                       records[r].queues[i],
                       records[r].packet.id
                       ));
            end
          end
      tb_check(lost == 0, $sformatf("%0d of %0d lossless copies lost", lost, copies));
      tb_check(
          sht_model_stat(STAT_DROP_REASON + 5) == 0, $sformatf(
          "%0d lossless copies dropped for lack of headroom", sht_model_stat(STAT_DROP_REASON + 5)
          ));
      tb_check(env.counters.lossless_drop_read == 0, $sformatf(
               "LOSSLESS_DROP_CNT counted %0d", env.counters.lossless_drop_read));

      // pool 1 never near full, so the class usage decides XOFF
      pool_bound = new(traffic_start, cycle);
      foreach (records[r])
        if (records[r].packet.prio == prio)
          foreach (records[r].queues[i]) add_copy_usage(pool_bound, records[r], i);
      pool_bound.finish();
      begin
        int most = pool_bound.highest(traffic_start, cycle);
        tb_check(most + 144 <= lossless_pool, $sformatf(
                 "pool 1 may have held %0d cells of %0d, so XOFF is not judged by usage",
                 most,
                 lossless_pool
                 ));
        $display("incast: pool 1 held at most %0d cells of %0d", most, lossless_pool);
      end

      // XOFF on every crossing of every sending class
      for (int port = 1; port < 6; port++) begin
        int k = port * 8 + prio;
        sht_adm_bounds usage = new(traffic_start, cycle);
        foreach (records[r])
        if (records[r].packet.port == port && records[r].packet.prio == prio)
          add_class_usage(usage, records[r]);
        usage.finish();
        check_xoff(k, usage, xoff_cells, xon_cells, rises, falls, worst_rise, worst_fall);
      end
      $display(
          "incast: %0d lossless copies, %0d certain XOFF crossings and %0d XON crossings checked, XOFF at most %0d and XON at most %0d cycles after the latest counter update",
          copies, rises, falls, worst_rise, worst_fall);
      tb_check(rises > 0 && falls > 0, "the incast never crossed XOFF and XON");
      tb_check(sht_model_stat(STAT_XOFF_CHECKS) > 0, "the model timed no XOFF edge");
    endtask
  endclass

  class test_incast_lossless_mcast7 extends sht_adm_test;
    int prio = 3;
    int xoff_cells = 200;
    int xon_cells = 150;
    int copies_per_group = 7;
    int rounds = 3;
    int paused_cycles = 6000;
    int running_cycles = 8000;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int ports[$] = '{4};
      int groups[$] = '{1, 2};
      int k = 4 * 8 + prio;
      int pool_size = (xoff_cells + 144) * copies_per_group;
      int headroom;
      int lossless_drops = 0;
      int most_shared = 0;
      int most_headroom = 0;
      int most_pool = 0;
      int rises = 0;
      int falls = 0;
      int worst_rise = 0;
      int worst_fall = 0;
      int copies = 0;
      int lost;
      longint traffic_start;
      longint stop;
      sht_adm_bounds pool_bound;
      void'($value$plusargs("PAUSE_CYCLES=%d", peer_pause_cycles));
      headroom = spec_headroom(port_rate_gbps(4), peer_pause_cycles);

      // one lossless class in pool 1, sized by the multicast pool rule
      env.firmware.standard_setup(8000);
      env.firmware.set_refill_pool(0);
      env.firmware.set_prio_pool(prio, 1);
      env.firmware.set_pool(1, pool_size);
      env.firmware.set_class_mode(4, 8'(1 << prio));
      env.firmware.set_iclass(k, xoff_cells, xon_cells, headroom);

      // egress class 3 of port 4 owns queues 280 to 287
      write_group(1, '{280, 281, 282, 283, 284, 285, 286});
      write_group(2, '{281, 282, 283, 284, 285, 286, 287});
      env.firmware.commit();
      start_monitor();
      $display("mcast7: pool 1 of %0d cells, headroom %0d cells, XOFF %0d, XON %0d", pool_size,
               headroom, xoff_cells, xon_cells);

      traffic_start = cycle;
      stop = cycle + rounds * (paused_cycles + running_cycles);
      fork
        record_xoff(stop + 2000);
        lossless_peers(ports, prio, groups, 64, stop);

        // egress class 35 is class 3 of port 4
        for (int round = 0; round < rounds; round++) begin
          env.egress.pause_vector[k] = 1'b1;
          env.wait_cycles(paused_cycles);
          env.egress.pause_vector[k] = 1'b0;
          env.wait_cycles(running_cycles);
        end

        // flop registers only, so no decision slot is taken
        while (cycle < stop) begin
          bit [31:0] value;
          env.wait_cycles(500);
          read_lossless_drops(lossless_drops);
          env.apb.read(REG_ICLASS + 20'(16 * k + 12), value);
          if (value[15:0] > most_shared) most_shared = value[15:0];
          if (value[31:16] > most_headroom) most_headroom = value[31:16];
          env.apb.read(REG_POOL_USED + 20'(4 * 1), value);
          if (value > most_pool) most_pool = value;
        end
      join
      env.settle();
      read_lossless_drops(lossless_drops);
      env.finish_traffic();
      monitor.finish();

      // no lossless copy dropped or lost
      lost = lossless_copies_lost(ports, prio, copies);
      tb_check(lost == 0, $sformatf("%0d of %0d lossless copies lost", lost, copies));
      tb_check(lossless_drops == 0, $sformatf(
               "LOSSLESS_DROP_CNT counted %0d during the incast", lossless_drops));
      tb_check(env.counters.lossless_drop_read == 0, $sformatf(
               "LOSSLESS_DROP_CNT counted %0d in all", env.counters.lossless_drop_read));
      tb_check(
          sht_model_stat(STAT_DROP_REASON + 5) == 0, $sformatf(
          "the model dropped %0d copies for lack of headroom", sht_model_stat(STAT_DROP_REASON + 5)
          ));
      tb_check(sht_model_stat(STAT_DROP_REASON + 1) == 0, $sformatf(
               "the model dropped %0d copies for lack of descriptors",
               sht_model_stat(
                   STAT_DROP_REASON + 1
               )
               ));
      tb_check(copies > 0, "no lossless multicast copy was sent");

      // the pool rule keeps pool 1 from filling before XOFF, so XOFF follows the class usage
      check_class_xoff(4, prio, xoff_cells, xon_cells, traffic_start, rises, falls, worst_rise,
                       worst_fall);
      tb_check(rises > 0, "class usage never certainly reached XOFF");
      tb_check(monitor.edges[k].size() > 0, $sformatf("o_pfc_xoff[%0d] never rose", k));
      tb_check(most_shared >= xoff_cells, $sformatf(
               "ICLASS_USAGE never showed the shared usage at XOFF (at most %0d)", most_shared));
      pool_bound = new(traffic_start, cycle);
      foreach (records[r]) foreach (records[r].queues[i]) add_copy_usage(pool_bound, records[r], i);
      pool_bound.finish();
      $display(
          "mcast7: %0d copies, %0d XOFF and %0d XON crossings checked (at most %0d and %0d cycles late), %0d XOFF edges",
          copies, rises, falls, worst_rise, worst_fall, monitor.edges[k].size());
      $display(
          "mcast7: polled at most %0d shared and %0d headroom cells, POOL_USED[1] at most %0d of %0d, copies held at most %0d",
          most_shared, most_headroom, most_pool, pool_size, pool_bound.highest(traffic_start, cycle
          ));
    endtask
  endclass

  class test_spill_abandon_mcast extends sht_adm_test;
    int spill_queues[$] = '{256, 257};
    int normal_queue = 0;
    int attempts = 6;
    // At this load the copy is popped from about 120 cycles after its last
    // beat, so most of these delays arm the failed write while it is staged.
    int delays[6] = '{180, 150, 210, 250, 120, 90};
    sht_packet jumbo;
    sht_adm_record jumbo_record;
    int cells_written[2];
    int first_block[2];
    longint jumbo_first_write;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    // Cells of the two spilled copies of the jumbo on the write channel, each
    // in order, with the block that holds the first cell of each. Slot 0 of a
    // block and cells of other packets sit between them and are skipped.
    task automatic watch_writes(longint stop);
      while (cycle < stop) begin
        @(posedge env.dram.vif.clk);
        if (env.dram.vif.wvalid !== 1'b1 || env.dram.vif.wready !== 1'b1) continue;
        if (jumbo == null || env.dram.aw_queue.size() == 0) continue;
        for (int c = 0; c < 2; c++) begin
          if (cells_written[c] >= 144) continue;
          if (c == 1 && cells_written[0] == 0) break;
          if (env.dram.cell_matches(jumbo, cells_written[c], env.dram.vif.wdata)) begin
            if (cells_written[c] == 0) begin
              first_block[c] = env.dram.aw_queue[0].block;
              if (jumbo_first_write < 0) jumbo_first_write = cycle;
            end
            cells_written[c]++;
            break;
          end
        end
      end
    endtask

    // One 9,216-byte packet to both spilling queues and the normal queue while
    // the spilling queues stream to DRAM, and a failed spill write after it.
    // A hit is a segment that ended with its copy popped and more than one
    // block of it never written, so some of its cells were never staged.
    task automatic attempt(int delay, output bit hit);
      longint abandon_before = env.dram.abandoned_segments;
      longint began = cycle;
      longint stop;
      int abandoned_queue = -1;
      int abandoned_copy = -1;
      hit = 0;
      jumbo = null;
      cells_written = '{0, 0};
      first_block = '{-1, -1};
      jumbo_first_write = -1;
      env.block_port(0);
      env.block_port(4);
      stop = cycle + 6000;
      fork
        offer(spill_queues, 120.0, 4000, 64, 1500);
        watch_writes(stop);
        begin
          env.wait_cycles(1500);
          if (multicast) begin
            jumbo = env.make(1, 0, spill_queues[0], 9216);
            jumbo.mcast = 1'b1;
            jumbo.group = 8'd1;
            note(jumbo, group_queues[1]);
            jumbo_record = records[records.size()-1];
            env.send(jumbo);
            while (jumbo.last_cycle == 0 && cycle < stop) @(negedge env.ctl.clk);
          end
          env.wait_cycles(delay);
          env.dram.fail_next_writes = 1;
          while (env.dram.abandoned_segments == abandon_before && cycle < stop)
          @(negedge env.ctl.clk);
          env.dram.fail_next_writes = 0;
        end
      join
      tb_check(env.dram.abandoned_segments == abandon_before + 1, $sformatf(
               "delay %0d: %0d segments abandoned after one failed write",
               delay,
               env.dram.abandoned_segments - abandon_before
               ));
      foreach (spill_queues[i])
      if (env.dram.abandoned_at[spill_queues[i]] >= began) abandoned_queue = spill_queues[i];

      // a block of the abandoned segment is lost and never handed out again,
      // so its queue still names the copy that was written to it
      for (int c = 0; c < 2; c++)
      if (first_block[c] >= 0 && env.dram.block_of.exists(first_block[c]) &&
          env.dram.block_of[first_block[c]].qid == abandoned_queue && abandoned_queue >= 0)
        abandoned_copy = c;

      // cells freed by the abandon are taken by other traffic before the
      // normal copy is read, so a cell freed early shows as corrupted bytes
      offer('{128, 129, 192, 193}, 40.0, 3000, 64, 1500);
      env.unblock_port(0);
      env.unblock_port(4);
      settle_migration($sformatf("abandon with delay %0d", delay));
      if (jumbo == null) return;
      hit = abandoned_copy >= 0 && cells_written[abandoned_copy] <= 144 - 32;
      tb_check(seen(jumbo_record, 2), $sformatf(
               "delay %0d: copy of packet %0d on normal queue %0d never left",
               delay,
               jumbo.id,
               normal_queue
               ));
      foreach (spill_queues[i]) begin
        if (spill_queues[i] == abandoned_queue) begin
          if (hit)
            tb_check(!seen(jumbo_record, i), $sformatf(
                     "delay %0d: copy of packet %0d dropped with the segment left queue %0d",
                     delay,
                     jumbo.id,
                     spill_queues[i]
                     ));
        end else
          tb_check(seen(jumbo_record, i), $sformatf(
                   "delay %0d: copy of packet %0d on queue %0d, whose segment was kept, never left",
                   delay,
                   jumbo.id,
                   spill_queues[i]
                   ));
      end
      $display(
          "spill abandon, delay %0d: jumbo copies written to DRAM from cycle %0d, %0d and %0d of 144 cells written, queue %0d abandoned at cycle %0d, %s",
          delay, jumbo_first_write, cells_written[0], cells_written[1], abandoned_queue,
          abandoned_queue >= 0 ? env.dram.abandoned_at[abandoned_queue] : -1,
          hit ? "a hit" : "no hit");
    endtask

    // admission drops and the packets lost with the abandoned segments
    task automatic check_drops(int queues[$]);
      bit [31:0] value;
      foreach (queues[i]) begin
        int q = queues[i];
        int expected = sht_model_counter(CNT_STATS_DROPS, q);
        env.apb.read(REG_STATS + 20'(32 * q + 16), value);
        tb_check(value == 32'(expected), $sformatf(
                 "STATS_DROPS[%0d] is %0d, model expects %0d (%0d packets lost in all)",
                 q,
                 value,
                 expected,
                 sht_model_stat(
                     STAT_LOST
                 )
                 ));
      end
    endtask

    virtual task body();
      int hits = 0;
      int runs = 0;
      errors_injected = 1;
      env.dram.errors_expected = 1;
      dram_latency_from_args(40);
      setup_spill(spill_queues, 32, 16, 48);

      // both spilling queues hold a copy, the sideband names the first
      write_group(1, '{spill_queues[0], spill_queues[1], normal_queue});
      env.firmware.commit();
      start_monitor();

      for (int i = 0; i < attempts && hits < 2; i++) begin
        bit hit;
        attempt(delays[i], hit);
        runs++;
        if (hit) hits++;
      end
      read_error_counters();
      tb_check(
          hits > 0, $sformatf(
          "no attempt of %0d ended a segment with the jumbo copy popped and partly staged", runs));
      tb_check(bresp_read == runs, $sformatf(
               "BRESP_ERR_CNT counted %0d failed bursts, %0d failed", bresp_read, runs));
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      finish_migration();
      monitor.finish();
      check_drops('{spill_queues[0], spill_queues[1], normal_queue});
      $display("spill abandon: %0d attempts, %0d hit, DRAM_LOST_BLOCKS %0d, %0d packets lost, %0d blocks of unsure queue",
               runs, hits, lost_blocks_read, sht_model_stat(STAT_LOST), env.dram.ambiguous_blocks);
    endtask
  endclass

  class test_mcast_slot_budget extends sht_adm_test;
    int window = 10000;
    int warmup = 1000;
    int unicast_queue = 264;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    // 64-byte packets offered back to back in a repeating pattern of groups
    // (0 for a unicast packet). The accepted rate must be the decision-slot
    // budget within 1%.
    task automatic measure(string label, int pattern[$]);
      int slots = 0;
      int first_record = records.size();
      int accepted = 0;
      longint copies = 0;
      longint from = cycle + warmup;
      longint to = from + window;
      real expected;
      real measured;
      int i = 0;
      foreach (pattern[j]) slots += pattern[j] == 0 ? 1 : group_queues[pattern[j]].size();
      expected = real'(pattern.size()) / real'(slots);

      while (cycle < to) begin
        if (env.ingress.pending() >= 8) begin
          @(negedge env.ctl.clk);
          continue;
        end
        if (pattern[i%pattern.size()] == 0) send_unicast(1, 0, unicast_queue, 64);
        else if (multicast) send_multicast(1, 0, pattern[i%pattern.size()], 64);
        else @(negedge env.ctl.clk);
        i++;
      end
      env.settle();
      env.check_counters(label);

      for (int r = first_record; r < records.size(); r++) begin
        longint first = records[r].packet.first_cycle;
        if (first < from || first >= to) continue;
        accepted++;
        copies += records[r].queues.size();
      end
      measured = real'(accepted) / real'(window);
      $display(
          "slot budget, %s: %0.2f Mpps accepted (%0.4f per cycle), budget %0.2f Mpps (%0d packets in %0d slots), ratio %0.4f, %0.1f million copies per second",
          label, measured * CLOCK_HZ / 1.0e6, measured, expected * CLOCK_HZ / 1.0e6, pattern.size(),
          slots, measured / expected, real'(copies) / real'(window) * CLOCK_HZ / 1.0e6);
      tb_check(
          measured >= 0.99 * expected && measured <= 1.01 * expected, $sformatf(
          "%s: %0.4f packets per cycle accepted, the budget gives %0.4f", label, measured, expected
          ));
    endtask

    virtual task body();
      void'($value$plusargs("CYCLES=%d", window));
      env.firmware.standard_setup(2000);
      write_group(1, '{256});
      write_group(2, '{256, 0});
      write_group(3, '{256, 257, 258, 259, 260, 261, 262});
      env.firmware.commit();

      measure("one copy", '{1});
      measure("two copies", '{2});
      measure("seven copies", '{3});

      // a quarter of the packets are two-copy multicast
      measure("unicast with two-copy multicast", '{0, 0, 0, 2});
      env.finish_traffic();
    endtask
  endclass

  class test_desc_exhaust_mcast extends sht_adm_test;
    int prio = 3;
    int xoff_cells = 300;
    int xon_cells = 200;
    int copies_per_group = 7;
    int incast_cycles = 20000;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int ports[$] = '{1, 2, 3, 4};
      int lossy_groups[$] = '{1, 2};
      int lossless_groups[$] = '{3, 4};
      int held_queues[$];
      int lossless_pool = 0;
      int headroom_copies = 0;
      int lossy_pool;
      int lossy_packets;
      int lossless_drops = 0;
      int desc_after_fill;
      int desc_peak;
      int rises = 0;
      int falls = 0;
      int worst_rise = 0;
      int worst_fall = 0;
      int copies = 0;
      int lost;
      bit [31:0] value;
      longint traffic_start;
      longint stop;
      void'($value$plusargs("PAUSE_CYCLES=%d", peer_pause_cycles));

      // Lossless pool by the pool rule and every headroom counted seven
      // times. The lossy pool takes the rest of the buffer, so it holds as
      // many descriptors as the budget allows.
      env.firmware.standard_setup(8000);
      env.firmware.set_refill_pool(0);
      env.firmware.set_prio_pool(prio, 1);
      foreach (ports[i]) begin
        int headroom = spec_headroom(port_rate_gbps(ports[i]), peer_pause_cycles);
        env.firmware.set_class_mode(ports[i], 8'(1 << prio));
        env.firmware.set_iclass(ports[i] * 8 + prio, xoff_cells, xon_cells, headroom);
        lossless_pool += (xoff_cells + 144) * copies_per_group;
        headroom_copies += headroom * copies_per_group;
      end
      lossy_pool = 65536 - lossless_pool - headroom_copies;
      env.firmware.set_pool(0, lossy_pool);
      env.firmware.set_pool(1, lossless_pool);
      env.firmware.set_pool(2, 0);
      env.firmware.set_pool(3, 0);

      // lossy groups on held ports 0 and 1, lossless groups on the
      // lossless class 3 of ports 2 and 4, which are paused
      write_group(1, '{0, 1, 2, 3, 4, 5, 6});
      write_group(2, '{64, 65, 66, 67, 68, 69, 70});
      write_group(3, '{280, 281, 282, 283, 284, 285, 286});
      write_group(4, '{152, 153, 154, 155, 156, 157, 158});
      env.firmware.commit();
      start_monitor();
      $display(
          "desc exhaust: lossy pool %0d cells, lossless pool %0d cells, headroom %0d cells counted seven times",
          lossy_pool, lossless_pool, headroom_copies);
      for (int g = 1; g <= 4; g++)
        for (int i = 0; i < group_queues[g].size(); i++) held_queues.push_back(group_queues[g][i]);

      // lossy copies fill their pool and stay
      env.block_port(0);
      env.block_port(1);
      env.egress.pause_vector[2*8+prio] = 1'b1;
      env.egress.pause_vector[4*8+prio] = 1'b1;
      lossy_packets = lossy_pool / copies_per_group + 300;
      for (int i = 0; i < lossy_packets && multicast; i++) begin
        while (env.ingress.pending() >= 8) @(negedge env.ctl.clk);
        send_multicast($urandom_range(5), 0, lossy_groups[i%2], 64);
      end
      env.settle(200);
      env.check_counters("lossy pool full", held_queues);
      env.apb.read(REG_DESC_USED, value);
      desc_after_fill = value[16:0];
      tb_check(sht_model_stat(STAT_DROP_REASON + 2) > 0,
               "the lossy copies never filled their pool");

      // lossless incast into the paused classes; the peers stop on XOFF,
      // and XOFF stays while nothing leaves
      traffic_start = cycle;
      stop = cycle + incast_cycles;
      fork
        record_xoff(stop + 2000);
        lossless_peers(ports, prio, lossless_groups, 64, stop);
        while (cycle < stop) begin
          env.wait_cycles(1000);
          read_lossless_drops(lossless_drops);
        end
      join
      env.settle(200);
      env.check_counters("lossless copies held", held_queues);
      env.apb.read(REG_DESC_USED, value);
      desc_peak = value[16:0];
      foreach (ports[i])
        tb_check(env.eg_vif.pfc_xoff[ports[i]*8+prio] === 1'b1, $sformatf(
                 "class %0d: o_pfc_xoff low with its egress paused", ports[i] * 8 + prio));

      // release and drain
      env.egress.pause_vector = '0;
      read_lossless_drops(lossless_drops);
      env.finish_traffic();
      monitor.finish();

      lost = lossless_copies_lost(ports, prio, copies);
      tb_check(lost == 0, $sformatf("%0d of %0d lossless copies lost", lost, copies));
      tb_check(copies > 0, "no lossless multicast copy was sent");
      tb_check(lossless_drops == 0 && env.counters.lossless_drop_read == 0, $sformatf(
               "LOSSLESS_DROP_CNT counted %0d", env.counters.lossless_drop_read));
      tb_check(sht_model_stat(STAT_DROP_REASON + 1) == 0, $sformatf(
               "the model dropped %0d copies for lack of descriptors",
               sht_model_stat(
                   STAT_DROP_REASON + 1
               )
               ));
      tb_check(
          sht_model_stat(STAT_DROP_REASON + 5) == 0, $sformatf(
          "the model dropped %0d copies for lack of headroom", sht_model_stat(STAT_DROP_REASON + 5)
          ));
      foreach (ports[i])
        check_class_xoff(ports[i], prio, xoff_cells, xon_cells, traffic_start, rises, falls,
                         worst_rise, worst_fall);
      tb_check(rises >= ports.size(), $sformatf(
               "%0d certain XOFF crossings for %0d classes", rises, ports.size()));
      $display(
          "desc exhaust: DESC_USED %0d after the lossy fill, %0d with the lossless copies held, of 65536; %0d lossless copies, %0d XOFF and %0d XON crossings checked",
          desc_after_fill, desc_peak, copies, rises, falls);
    endtask
  endclass


  // Budget met exactly: 64 lossy queues of ports 0 to 3 spill 9,216-byte
  // packets while their ports are held, and a lossless incast from five ports
  // runs into port 4. Pools, refill pool and headroom add up to the buffer.
  class test_spill_held_budget extends sht_adm_test;
    int prio = 3;
    int xoff_cells = 1000;
    int xon_cells = 800;
    int refill_pool = 12288;
    int refill_target = 192;
    int flood_cycles = 60000;
    real flood_gbps = 360.0;
    int pause_cycles = 575;
    int held_ports[$] = '{0, 1, 2, 3};
    int incast_ports[$] = '{0, 1, 2, 3, 5};
    int incast_queues[$] = '{280, 281, 282, 283, 284, 285, 286, 287};
    int lossy_queues[$];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 3_000_000;
      void'($value$plusargs("FLOOD_CYCLES=%d", flood_cycles));
    endfunction

    // 9,216-byte lossy packets over the spilling queues, from ingress port 4
    task automatic flood(longint stop);
      real tokens = 0.0;
      int turn = 0;
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        tokens += bytes_per_cycle(flood_gbps);
        if (tokens >= real'(9216 + WIRE_OVERHEAD)) begin
          tokens -= real'(9216 + WIRE_OVERHEAD);
          send_unicast(4, $urandom_range(2), lossy_queues[turn], 9216);
          turn = (turn + 1) % lossy_queues.size();
        end
      end
    endtask

    // each peer at its line rate, stopping one pause delay after its XOFF
    task automatic incast(longint stop);
      int sizes[$] = '{64, 65, 129, 1500, 4000, 9216};
      real tokens[6] = '{0.0, 0.0, 0.0, 0.0, 0.0, 0.0};
      int next_length[6];
      foreach (next_length[p]) next_length[p] = sizes[$urandom_range(sizes.size()-1)];
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        foreach (incast_ports[i]) begin
          int port = incast_ports[i];
          bit paused = cycle >= pause_cycles &&
              xoff_history[(cycle-pause_cycles)%1024][port*8+prio];
          tokens[port] += env.egress.mac[port].bytes_per_cycle;
          if (paused) tokens[port] = 0.0;
          else if (tokens[port] >= real'(next_length[port] + WIRE_OVERHEAD)) begin
            tokens[port] -= real'(next_length[port] + WIRE_OVERHEAD);
            send_unicast(port, prio, incast_queues[$urandom_range(incast_queues.size()-1)],
                         next_length[port]);
            next_length[port] = sizes[$urandom_range(sizes.size()-1)];
          end
        end
      end
    endtask

    virtual task body();
      int headroom[6];
      int headroom_sum = 0;
      int lossless_pool;
      int lossy_pool;
      int lossless_drops = 0;
      int least_free = BUFFER_CELLS;
      int most_pool[2] = '{0, 0};
      int most_refill = 0;
      int lost;
      int copies = 0;
      longint refused_before;
      longint refused_flood;
      longint spilled_before;
      longint stop;
      longint total;
      real dram_rate = env.dram.bytes_per_cycle;
      foreach (held_ports[i])
        for (int c = 0; c < 2; c++)
          for (int j = 0; j < 8; j++) lossy_queues.push_back(held_ports[i] * 64 + c * 8 + j);

      // class 3 lossless on every port, with its headroom by the formula and
      // pool 1 by the lossless pool rule; pool 0 takes the rest of the buffer
      for (int port = 0; port < 6; port++) begin
        headroom[port] = spec_headroom(port_rate_gbps(port), pause_cycles);
        headroom_sum += headroom[port];
      end
      lossless_pool = 6 * (xoff_cells + 144);
      lossy_pool = BUDGET_CELLS - lossless_pool - refill_pool - headroom_sum;
      setup_spill(lossy_queues, 64, 32, refill_target, DRAM_REGION_BLOCKS, refill_pool);
      env.firmware.set_prio_pool(prio, 1);
      env.firmware.set_pool(0, lossy_pool);
      env.firmware.set_pool(1, lossless_pool);
      env.firmware.set_pool(2, 0);
      env.firmware.set_pool(3, 0);
      for (int port = 0; port < 6; port++) begin
        env.firmware.set_class_mode(port, 8'(1 << prio));
        env.firmware.set_iclass(port * 8 + prio, xoff_cells, xon_cells, headroom[port]);
      end
      env.firmware.commit();
      total = sht_model_budget_total(sht_model_budget_configs() - 1);
      tb_check(total == BUDGET_CELLS, $sformatf(
               "budget of the configuration is %0d cells, the test needs exactly %0d", total,
               BUDGET_CELLS));
      $display(
          "held budget: pool 0 %0d, pool 1 %0d, refill pool %0d, headroom %0d (%0d per 25G port), total %0d",
          lossy_pool, lossless_pool, refill_pool, headroom_sum, headroom[0], total);
      start_monitor();
      foreach (held_ports[i]) env.block_port(held_ports[i]);

      // DRAM at half its rate, so that pool 0 fills in the flood
      env.dram.bytes_per_cycle = dram_rate / 2.0;
      foreach (xoff_history[i]) xoff_history[i] = '0;
      refused_before = tb_in_wait_cycles;
      spilled_before = env.dram.packets_spilled;
      stop = cycle + flood_cycles;
      fork
        record_xoff(stop + 2000);
        flood(stop);
        incast(stop);

        // egress class 3 of port 4 paused for long spans, so the incast fills
        // its pool up to XOFF and takes headroom
        while (cycle < stop) begin
          env.egress.pause_vector[4*8+prio] = 1'b1;
          env.wait_cycles(20000);
          env.egress.pause_vector[4*8+prio] = 1'b0;
          env.wait_cycles(5000);
        end

        // flop registers only, so no decision slot is taken
        while (cycle < stop) begin
          bit [31:0] value;
          env.wait_cycles(250);
          read_lossless_drops(lossless_drops);
          env.apb.read(REG_FREE_CELLS, value);
          if (int'(value) < least_free) least_free = value;
          for (int pool = 0; pool < 2; pool++) begin
            env.apb.read(REG_POOL_USED + 20'(4 * pool), value);
            if (int'(value) > most_pool[pool]) most_pool[pool] = value;
          end
          env.apb.read(REG_REFILL_POOL_USED, value);
          if (int'(value) > most_refill) most_refill = value;
        end
      join
      env.egress.pause_vector[4*8+prio] = 1'b0;
      refused_flood = tb_in_wait_cycles - refused_before;
      tb_check(env.dram.packets_spilled > spilled_before, "no lossy packet was written to DRAM");
      $display(
          "held budget: flood of %0d cycles, ingress beats refused in %0d cycles, FREE_CELLS at least %0d, POOL_USED at most %0d and %0d, REFILL_POOL_USED at most %0d, %0d packets written to DRAM",
          flood_cycles, refused_flood, least_free, most_pool[0], most_pool[1], most_refill,
          env.dram.packets_spilled - spilled_before);

      // quiescent with the ports still held
      env.dram.bytes_per_cycle = dram_rate;
      settle_migration("ports held");

      // the held ports drain at four times their line rate, to keep the run short
      foreach (held_ports[i]) env.egress.mac[held_ports[i]].bytes_per_cycle *= 4.0;
      read_lossless_drops(lossless_drops);
      finish_migration();
      monitor.finish();

      // no lossless copy dropped or lost
      lost = lossless_copies_lost(incast_ports, prio, copies);
      tb_check(copies > 0, "no lossless packet was sent");
      tb_check(lost == 0, $sformatf("%0d of %0d lossless copies lost", lost, copies));
      tb_check(lossless_drops == 0 && env.counters.lossless_drop_read == 0, $sformatf(
               "LOSSLESS_DROP_CNT counted %0d", env.counters.lossless_drop_read));
      tb_check(
          sht_model_stat(STAT_DROP_REASON + 5) == 0, $sformatf(
          "the model dropped %0d lossless copies for lack of headroom", sht_model_stat(
          STAT_DROP_REASON + 5)));
      $display("held budget: %0d lossless packets, %0d lossy drops by the pool", copies,
               sht_model_stat(STAT_DROP_REASON + 2));
    endtask
  endclass

  // Budget met exactly, nearly all of it in pool 0. The egress stream is held
  // for long spans while every port sends 9,216-byte and mixed packets, so the
  // pool fills while the egress window holds launched copies whose charges are
  // already released. +OVER_BUDGET=n raises pool 0 by n cells and breaks the
  // budget on purpose, to show that the end-of-test check then sees stalls.
  class test_budget_egress_hold extends sht_adm_test;
    int side_pool = 512;
    int side_prio = 1;
    int holds = 5;
    int first_hold_cycles = 45000;
    int hold_cycles = 15000;
    int release_cycles = 3000;
    int over_budget = 0;
    int sizes[$] = '{64, 65, 129, 1500, 1920, 4000};
    bit watching;
    longint wait_cycles[$];
    longint egress_last[int unsigned];
    longint unexplained_waits = 0;
    longint first_unexplained = -1;
    int unexplained_bound = 0;
    int unexplained_spans = 0;
    int free_samples[longint];
    int most_held_at_wait = 0;
    int least_free = BUFFER_CELLS;
    int most_window = 0;
    longint hold_samples = 0;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 3_000_000;
      void'($value$plusargs("OVER_BUDGET=%d", over_budget));
      void'($value$plusargs("HOLDS=%d", holds));
    endfunction

    // half the packets 9,216 bytes, one in eight of them on the side pool
    task automatic traffic(longint stop);
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        while (env.ingress.pending() < 4) begin
          int port = $urandom_range(5);
          int prio = $urandom_range(7) == 0 ? side_prio : 0;
          int length = $urandom_range(1) ? 9216 : sizes[$urandom_range(sizes.size()-1)];
          send_unicast(port, prio, port * 64 + prio * 8 + $urandom_range(7), length);
        end
      end
    endtask

    // refused ingress beats, and the last egress beat of every packet
    task automatic watch_streams();
      bit open[6];
      int unsigned open_id[6];
      while (watching) begin
        @(posedge env.ctl.clk);
        if (env.in_vif.tvalid === 1'b1 && env.in_vif.tready !== 1'b1 && env.dram.init_done)
          wait_cycles.push_back(cycle);
        if (env.eg_vif.tvalid === 1'b1 && env.eg_vif.tready === 1'b1 && env.eg_vif.tdest < 6) begin
          int port = env.eg_vif.tdest;
          if (!open[port]) begin
            open[port] = 1;
            open_id[port] = env.eg_vif.tdata[63:32];
          end
          if (env.eg_vif.tlast) begin
            open[port] = 0;
            egress_last[open_id[port]] = cycle;
          end
        end
      end
    endtask

    // the packet whose beat waits and the one before it
    function void describe_wait(longint when, int bound);
      int at = -1;
      longint sampled = when;
      foreach (records[i]) begin
        sht_packet p = records[i].packet;
        if (p.last_cycle >= when && (p.first_cycle <= when || at < 0)) begin
          at = i;
          if (p.first_cycle <= when) break;
        end
      end
      if (free_samples.prev(sampled))
        $display("egress hold: FREE_CELLS read %0d at cycle %0d, before the refused cycle %0d",
                 free_samples[sampled], sampled, when);
      if (at < 1) begin
        $display("egress hold: ingress beat refused in cycle %0d with at most %0d cells in use", when,
                 bound);
        return;
      end
      $display(
          "egress hold: ingress beat refused in cycle %0d with at most %0d cells in use, packet %0d of %0d bytes (%s, first beat %0d) after packet %0d of %0d bytes (%s, last beat %0d)",
          when, bound, records[at].packet.id, records[at].packet.length,
          egress_last.exists(records[at].packet.id) ? "sent" : "dropped",
          records[at].packet.first_cycle, records[at-1].packet.id, records[at-1].packet.length,
          egress_last.exists(records[at-1].packet.id) ? "sent" : "dropped",
          records[at-1].packet.last_cycle);
    endfunction

    // Cells that can be in use at each refused cycle: every packet that left
    // on egress, from its first ingress beat to its last egress beat, and the
    // packet being written whatever its fate. Where that leaves two cells
    // free, the buffer cannot be the reason for the wait.
    function void judge_waits();
      int held[];
      held = new[wait_cycles.size()];
      foreach (records[i]) begin
        sht_packet p = records[i].packet;
        longint last;
        if (!egress_last.exists(p.id)) continue;
        last = egress_last[p.id];
        foreach (wait_cycles[w])
        if (wait_cycles[w] >= p.first_cycle && wait_cycles[w] < last) held[w] += records[i].cells();
      end
      foreach (wait_cycles[w]) begin
        int bound = held[w] + 144;
        if (bound > most_held_at_wait) most_held_at_wait = bound;
        if (bound <= BUFFER_CELLS - 2) begin
          unexplained_waits++;
          if (first_unexplained < 0) begin
            first_unexplained = wait_cycles[w];
            unexplained_bound = bound;
          end
          if (w == 0 || wait_cycles[w-1] != wait_cycles[w] - 1) begin
            unexplained_spans++;
            if (unexplained_spans <= 8) describe_wait(wait_cycles[w], bound);
          end
        end
      end
    endfunction

    // cells held beyond the pool charges, sampled while the stream is held
    task automatic sample_buffer(longint stop);
      while (cycle < stop) begin
        bit [31:0] free_cells;
        bit [31:0] used[2];
        env.wait_cycles(200);
        env.apb.read(REG_FREE_CELLS, free_cells);
        env.apb.read(REG_POOL_USED, used[0]);
        env.apb.read(REG_POOL_USED + 20'(4), used[1]);
        if (int'(free_cells) < least_free) least_free = free_cells;
        free_samples[cycle] = free_cells;
        if (env.egress.tready_low_percent == 100) begin
          int window = BUFFER_CELLS - int'(free_cells) - int'(used[0]) - int'(used[1]);
          hold_samples++;
          if (window > most_window) most_window = window;
        end
      end
    endtask

    virtual task body();
      longint total;
      longint stop;
      longint traffic_start;
      int run_cycles = first_hold_cycles + (holds - 1) * hold_cycles + holds * release_cycles;

      env.firmware.standard_setup(8000);
      env.firmware.set_global(0, 0);
      env.firmware.set_refill_pool(0);
      env.firmware.set_prio_pool(side_prio, 1);
      env.firmware.set_pool(0, BUDGET_CELLS + over_budget - side_pool);
      env.firmware.set_pool(1, side_pool);
      env.firmware.set_pool(2, 0);
      env.firmware.set_pool(3, 0);
      env.firmware.commit();
      total = sht_model_budget_total(sht_model_budget_configs() - 1);
      tb_check(total == BUDGET_CELLS + over_budget, $sformatf(
               "budget of the configuration is %0d cells, the test needs %0d", total,
               BUDGET_CELLS + over_budget));
      if (over_budget > 0)
        $display("egress hold: budget broken on purpose by %0d cells (pool 0 %0d)", over_budget,
                 BUDGET_CELLS + over_budget - side_pool);
      $display("egress hold: pool 0 %0d, pool 1 %0d, budget total %0d of %0d",
               BUDGET_CELLS + over_budget - side_pool, side_pool, total, BUDGET_CELLS);

      // the stream, not the ports, limits the egress while it runs
      for (int p = 0; p < 6; p++) env.egress.mac[p].bytes_per_cycle *= 2.0;

      traffic_start = cycle;
      stop = cycle + run_cycles;
      watching = 1;
      fork
        watch_streams();
      join_none
      fork
        traffic(stop);
        sample_buffer(stop);
        begin
          for (int h = 0; h < holds; h++) begin
            env.egress.tready_low_percent = 100;
            env.wait_cycles(h == 0 ? first_hold_cycles : hold_cycles);
            env.egress.tready_low_percent = h % 2 ? 0 : 40;
            env.wait_cycles(release_cycles);
          end
        end
      join
      env.egress.tready_low_percent = 0;

      // drain
      env.finish_traffic();
      watching = 0;
      env.wait_cycles(2);

      judge_waits();
      $display(
          "egress hold: %0d cycles of traffic, FREE_CELLS at least %0d, at most %0d cells held past the pool charges in %0d samples of a held stream, %0d drops by the pool",
          run_cycles, least_free, most_window, hold_samples, sht_model_stat(STAT_DROP_REASON + 2));
      $display(
          "egress hold: ingress beats refused in %0d cycles, at most %0d cells in use at any of them, %0d of them in %0d spans with two cells certainly free",
          wait_cycles.size(), most_held_at_wait, unexplained_waits, unexplained_spans);
      tb_check(sht_model_stat(STAT_DROP_REASON + 2) > 0, "the pool never filled");
      tb_check(unexplained_waits == 0, $sformatf(
               "ingress beat refused in %0d cycles (first at %0d) with at most %0d cells in use",
               unexplained_waits, first_unexplained, unexplained_bound));
    endtask
  endclass

  function automatic sht_test create_adm_test(string name, sht_env env);
    test_dt_settle dt_settle;
    test_guarantee_under_aggressor_mcast_spill guarantee_mcast_spill;
    test_incast_lossless_mcast_spill incast_mcast_spill;
    test_incast_lossless_mcast7 incast_mcast7;
    test_spill_abandon_mcast spill_abandon;
    test_mcast_slot_budget slot_budget;
    test_desc_exhaust_mcast desc_exhaust;
    test_spill_held_budget held_budget;
    test_budget_egress_hold egress_hold;
    test_dt_alpha_range alpha_range;
    case (name)
      "dt_settle": begin
        dt_settle = new(name, env);
        return dt_settle;
      end
      "guarantee_under_aggressor_mcast_spill": begin
        guarantee_mcast_spill = new(name, env);
        return guarantee_mcast_spill;
      end
      "incast_lossless_mcast_spill": begin
        incast_mcast_spill = new(name, env);
        return incast_mcast_spill;
      end
      "incast_lossless_mcast7": begin
        incast_mcast7 = new(name, env);
        return incast_mcast7;
      end
      "spill_abandon_mcast": begin
        spill_abandon = new(name, env);
        return spill_abandon;
      end
      "mcast_slot_budget": begin
        slot_budget = new(name, env);
        return slot_budget;
      end
      "desc_exhaust_mcast": begin
        desc_exhaust = new(name, env);
        return desc_exhaust;
      end
      "spill_held_budget": begin
        held_budget = new(name, env);
        return held_budget;
      end
      "budget_egress_hold": begin
        egress_hold = new(name, env);
        return egress_hold;
      end
      "dt_alpha_range": begin
        alpha_range = new(name, env);
        return alpha_range;
      end
      default: return null;
    endcase
  endfunction

endpackage
