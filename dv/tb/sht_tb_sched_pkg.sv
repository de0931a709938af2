// Class members are set and read through object handles, which the linter does
// not follow, and the testbench widens fields to int and cycle counts to longint
// on purpose. The file holds several classes of one package.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */

package sht_tb_sched_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;

  import "DPI-C" function int sht_sched_backlogged(
    int level,
    int index,
    longint from,
    longint to
  );
  import "DPI-C" function int sht_sched_check_shares(
    int level,
    int parent,
    longint from,
    longint to,
    longint window,
    output int windows,
    output int unsteady
  );
  import "DPI-C" function int sht_sched_check_strict(
    int level,
    int parent,
    longint from,
    longint to,
    int allowance,
    output int checked
  );
  import "DPI-C" function int sht_sched_check_strict_launched(
    int level,
    int parent,
    longint from,
    longint to,
    int allowance,
    output int checked
  );
  import "DPI-C" function int sht_sched_check_rate(
    int level,
    int index,
    int bucket,
    longint from,
    longint to,
    longint window,
    output int windows,
    output int unsteady
  );
  import "DPI-C" function int sht_sched_check_pause(
    int eclass,
    longint rise,
    longint fall,
    output int launched
  );
  import "DPI-C" function void sht_sched_print_gaps(
    int level,
    int index,
    longint from,
    longint to
  );
  import "DPI-C" function longint sht_sched_in_queue_from(int id);
  import "DPI-C" function longint sht_sched_launch_floor(int id);
  import "DPI-C" function longint sht_sched_bytes(
    int level,
    int index,
    longint from,
    longint to
  );
  import "DPI-C" function int sht_sched_queue_launches(
    int qid,
    longint launched_from,
    longint first_before
  );

  localparam int LEVEL_QUEUE = 0;
  localparam int LEVEL_CLASS = 1;
  localparam int LEVEL_PORT = 2;
  localparam int RATE_CIR = 0;
  localparam int RATE_PIR = 1;

  localparam bit [19:0] REG_PORT_CFG = 20'h120;
  localparam bit [19:0] REG_PORT_CIR = 20'h160;
  localparam bit [19:0] REG_PORT_PIR = 20'h180;
  localparam bit [19:0] REG_PORT_CBS = 20'h1A0;
  localparam bit [19:0] REG_PORT_PBS = 20'h1C0;

  localparam longint SHARE_WINDOW = 200_000;
  localparam longint WARMUP = 20_000;
  localparam longint PHASE = SHARE_WINDOW + SHARE_WINDOW / 10;
  localparam longint TAIL = 20_000;
  localparam int PAUSE_LAT = 2;
  localparam int CREDIT_UNLIMITED = 65535;

  // packets kept in flight per queue where the egress stream is throttled
  localparam int PORT_FEED_DEPTH = 200;

  // The model takes a launch to come at most 4,096 cycles before its first
  // beat, so the traffic runs on unchanged this long after a span to show the
  // span's end backlogged.
  localparam longint SPAN_TAIL = 6000;

  // the launch of a held selection and of the look-ahead behind it
  localparam int CLASS_ALLOWANCE = 2;
  localparam int QUEUE_ALLOWANCE = 1;

  // rate in bytes per cycle, 8.16 fixed point
  function automatic int rate_field(real gbps);
    return int'(gbps * 1.0e9 / 8.0 / CLOCK_HZ * 65536.0);
  endfunction

  class sht_sched_test extends sht_test;
    int depth[1024];
    int min_length[1024];
    int max_length[1024];
    int feed_queues[$];
    int sent[1024];
    longint seen_base[1024];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 4_000_000;
    endfunction

    // registers

    task automatic set_queue_mode(int q, bit strict, int quantum);
      env.apb.write(REG_QCFG + 20'(16 * q + 4), {16'(quantum), 7'h0, strict, 8'h0});
    endtask

    task automatic set_class(int e, bit strict, bit shaper, int quantum);
      env.apb.write(REG_ECLASS + 20'(32 * e + 4), {16'(quantum), 14'h0, shaper, strict});
    endtask

    task automatic set_class_shaper(int e, int cir, int pir, int cbs, int pbs);
      env.apb.write(REG_ECLASS + 20'(32 * e + 8), 32'(cir));
      env.apb.write(REG_ECLASS + 20'(32 * e + 12), 32'(pir));
      env.apb.write(REG_ECLASS + 20'(32 * e + 16), 32'(cbs));
      env.apb.write(REG_ECLASS + 20'(32 * e + 20), 32'(pbs));
    endtask

    task automatic set_port(int port, bit strict, bit shaper, int quantum);
      env.apb.write(REG_PORT_CFG + 20'(4 * port), {16'(quantum), 14'h0, shaper, strict});
    endtask

    task automatic set_port_shaper(int port, int cir, int pir, int cbs, int pbs);
      env.apb.write(REG_PORT_CIR + 20'(4 * port), 32'(cir));
      env.apb.write(REG_PORT_PIR + 20'(4 * port), 32'(pir));
      env.apb.write(REG_PORT_CBS + 20'(4 * port), 32'(cbs));
      env.apb.write(REG_PORT_PBS + 20'(4 * port), 32'(pbs));
    endtask

    function int first_queue(int e);
      return (e / 8) * 64 + (e % 8) * 8;
    endfunction

    // traffic

    task automatic feed(int q, int packets, int shortest = 64, int longest = 1500);
      if (depth[q] == 0 && packets > 0) feed_queues.push_back(q);
      depth[q] = packets;
      min_length[q] = shortest;
      max_length[q] = longest;
    endtask

    task automatic feed_class(int e, int queues, int packets, int shortest = 64,
                              int longest = 1500);
      for (int i = 0; i < queues; i++) feed(first_queue(e) + i, packets, shortest, longest);
    endtask

    task automatic stop_feeding();
      foreach (feed_queues[i]) depth[feed_queues[i]] = 0;
    endtask

    // packets lost to a reset never reach egress, so count afresh
    function void rebase();
      for (int q = 0; q < 1024; q++) begin
        sent[q] = 0;
        seen_base[q] = env.egress.queue_packets[q];
      end
    endfunction

    // Each fed queue is topped up to its depth in packets sent and not yet
    // seen at egress, so it stays backlogged whatever share it gets.
    task automatic feeder();
      int next = 0;
      rebase();
      forever begin
        @(negedge env.ctl.clk);
        for (int n = 0; n < 64 && feed_queues.size() > 0; n++) begin
          int q;
          longint in_flight;
          next = (next + 1) % feed_queues.size();
          q = feed_queues[next];
          in_flight = longint'(sent[q]) - (env.egress.queue_packets[q] - seen_base[q]);
          if (in_flight < depth[q]) begin
            env.send(env.make($urandom_range(5), 1, q, $urandom_range(max_length[q], min_length[q])
                     ));
            sent[q]++;
          end
        end
      end
    endtask

    task automatic start_feeder();
      fork
        feeder();
      join_none
    endtask

    // The model knows a packet once it leaves, so a check of a span waits until
    // the packets that were queued at its end have left.
    task automatic measure(output longint from, output longint to, input longint length = PHASE);
      from = cycle;
      env.wait_cycles(int'(length));
      to = cycle;
      env.wait_cycles(int'(TAIL));
    endtask

    // Every packet sent has reached the egress stream, so the model knows it.
    // The MACs may still hold beats, which a check of the scheduler needs not
    // wait for.
    task automatic wait_egress(longint limit = 2_000_000);
      longint begin_cycle = cycle;
      while ((env.ingress.pending() > 0 ||
              env.egress.packets_received < longint'(env.ingress.packets_sent)) &&
             cycle - begin_cycle < limit)
        @(negedge env.ctl.clk);
      tb_check(cycle - begin_cycle < limit, $sformatf(
               "%0d of %0d packets sent reached egress in %0d cycles", env.egress.packets_received,
               env.ingress.packets_sent, limit));
    endtask

    // checks

    task automatic check_shares(string what, int level, int parent, longint from, longint to,
                                longint window = SHARE_WINDOW);
      int windows;
      int unsteady;
      int failed = sht_sched_check_shares(level, parent, from, to, window, windows, unsteady);
      $display("%s: %0d windows of %0d cycles from %0d to %0d, %0d failed, %0d not steady", what,
               windows, window, from, to, failed, unsteady);
      tb_check(windows > 0, $sformatf("%s: no window to check from %0d to %0d", what, from, to));
      tb_check(unsteady == 0, $sformatf(
               "%s: %0d windows in which a child was not certainly backlogged", what, unsteady));
      tb_check(failed == 0, $sformatf(
               "%s: %0d byte shares outside 2%% of their weights", what, failed));
    endtask

    task automatic check_strict(string what, int level, int parent, longint from, longint to,
                                int allowance);
      int checked;
      int failed = sht_sched_check_strict(level, parent, from, to, allowance, checked);
      $display("%s: %0d launches checked from %0d to %0d, %0d broke strict precedence", what,
               checked, from, to, failed);
      tb_check(checked > 0, $sformatf("%s: no strict child was backlogged", what));
      tb_check(failed == 0, $sformatf(
               "%s: %0d launches of a lower child while a strict child was backlogged", what, failed
               ));
    endtask

    // launches from cycle from on only, each a lower child's fault
    task automatic check_strict_launched(string what, int level, int parent, longint from,
                                         longint to);
      int checked;
      int failed = sht_sched_check_strict_launched(level, parent, from, to, 0, checked);
      $display("%s: %0d launches from cycle %0d to %0d checked, %0d broke strict precedence",
               what, checked, from, to, failed);
      tb_check(checked > 0, $sformatf("%s: no strict child was backlogged", what));
      tb_check(failed == 0, $sformatf(
               "%s: %0d launches of a lower child while a strict child was backlogged", what, failed
               ));
    endtask

    task automatic check_rate(string what, int level, int index, int bucket, longint from,
                              longint to, longint window = SHARE_WINDOW);
      int windows;
      int unsteady;
      int failed = sht_sched_check_rate(level, index, bucket, from, to, window, windows, unsteady);
      $display("%s: %0d windows from %0d to %0d, %0d failed, %0d not steady", what, windows, from,
               to, failed, unsteady);
      tb_check(windows > 0, $sformatf("%s: no window to check from %0d to %0d", what, from, to));
      tb_check(unsteady == 0, $sformatf(
               "%s: %0d windows in which the child was not certainly backlogged", what, unsteady));
      tb_check(failed == 0, $sformatf("%s: %0d windows outside 1%% of the rate", what, failed));
    endtask

    task automatic finish();
      stop_feeding();
      env.finish_traffic();
      expect_no_drops();
    endtask
  endclass

  // queue level: three weighted queues of class 0 on port 0
  class test_dwrr_shares extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int quanta[3] = '{1000, 2000, 4000};
      longint window = SHARE_WINDOW;
      longint t0;
      longint t1;
      void'($value$plusargs("CYCLES=%d", window));
      setup_standard(12000);
      for (int i = 0; i < 3; i++) set_queue_mode(i, 1'b0, quanta[i]);
      env.firmware.commit();
      for (int i = 0; i < 3; i++) feed(i, 40);
      start_feeder();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1, window + window / 5);
      check_shares("queue shares, class 0", LEVEL_QUEUE, 0, t0, t1, window);
      stop_feeding();
      env.settle();
      env.check_counters("after the weighted run");
      finish();
    endtask
  endclass

  // class level: four weighted classes of port 4, two queues each
  class test_dwrr_shares_class extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int quanta[4] = '{1500, 3000, 4500, 6000};
      longint t0;
      longint t1;
      setup_standard(12000);
      for (int c = 0; c < 4; c++) set_class(32 + c, 1'b0, 1'b0, quanta[c]);
      env.firmware.commit();
      for (int c = 0; c < 4; c++) feed_class(32 + c, 2, 40);
      start_feeder();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1, SHARE_WINDOW + SHARE_WINDOW / 5);
      check_shares("class shares, port 4", LEVEL_CLASS, 4, t0, t1);
      finish();
    endtask
  endclass

  // Port level. The egress stream is throttled below the ports' demand and
  // credits bound nothing, so the ports share the stream by their quanta.
  // Each judged port is one class of two queues kept deep enough that the
  // model shows it backlogged although a launch may come up to 4,096 cycles
  // before its first beat.
  class test_dwrr_shares_port extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 6_000_000;
    endfunction

    task automatic run_shares(string what, int ports[$], int quanta[$]);
      longint t0;
      longint t1;
      longint window = SHARE_WINDOW;
      for (int p = 0; p < 6; p++) set_port(p, 1'b0, 1'b0, 2048);
      foreach (ports[i]) set_port(ports[i], 1'b0, 1'b0, quanta[i]);
      env.firmware.commit();
      env.egress.tready_low_percent = 75;
      foreach (ports[i]) feed_class(8 * ports[i], 2, PORT_FEED_DEPTH, 64, 512);
      env.wait_cycles(int'(WARMUP));
      t0 = cycle;
      env.wait_cycles(int'(window + window / 5));
      t1 = cycle;
      env.wait_cycles(int'(SPAN_TAIL));

      // the model knows a packet once it has left, so judge after the drain
      stop_feeding();
      env.egress.tready_low_percent = 0;
      wait_egress();
      foreach (ports[i])
        if (!sht_sched_backlogged(LEVEL_PORT, ports[i], t0, t1))
          sht_sched_print_gaps(LEVEL_PORT, ports[i], t0, t1);
      check_shares(what, LEVEL_PORT, 0, t0, t1, window);
    endtask

    virtual task body();
      setup_standard(12000);
      for (int p = 0; p < 6; p++) env.firmware.set_credit_init(p, CREDIT_UNLIMITED);
      start_feeder();
      run_shares("port shares 1:2:4:8", '{0, 1, 2, 3}, '{500, 1000, 2000, 4000});
      run_shares("port shares 3:1", '{4, 1}, '{3000, 1000});
      finish();
    endtask
  endclass

  // strict queues on port 0 and strict classes on port 1; the highest
  // strict child stops being fed in each phase so the next one takes over
  class test_strict_priority extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      longint phase_start;
      longint phase_cycles = 30000;
      setup_standard(12000);
      set_queue_mode(0, 1'b1, 0);
      set_queue_mode(1, 1'b1, 0);
      set_queue_mode(2, 1'b0, 1500);
      set_queue_mode(3, 1'b0, 3000);
      set_class(8, 1'b1, 1'b0, 0);
      set_class(9, 1'b1, 1'b0, 0);
      set_class(10, 1'b0, 1'b0, 1500);
      set_class(11, 1'b0, 1'b0, 3000);
      env.firmware.commit();
      for (int i = 0; i < 4; i++) begin
        feed(i, 30);
        feed_class(8 + i, 2, 30);
      end
      start_feeder();
      phase_start = cycle;
      for (int phase = 0; phase < 3; phase++) begin
        if (phase > 0) begin
          feed(phase - 1, 0);
          feed_class(8 + phase - 1, 2, 0);
        end
        env.wait_cycles(int'(phase_cycles));
      end
      env.wait_cycles(int'(TAIL));
      check_strict("strict queues, class 0", LEVEL_QUEUE, 0, phase_start, cycle - TAIL,
                   QUEUE_ALLOWANCE);
      check_strict("strict classes, port 1", LEVEL_CLASS, 1, phase_start, cycle - TAIL,
                   CLASS_ALLOWANCE);
      phase_start = cycle - TAIL - phase_cycles;
      for (int i = 2; i < 4; i++) begin
        tb_check(sht_sched_bytes(LEVEL_QUEUE, i, phase_start, cycle) > 0, $sformatf(
                 "weighted queue %0d sent nothing once the strict queues were empty", i));
        tb_check(sht_sched_bytes(LEVEL_CLASS, 8 + i, phase_start, cycle) > 0, $sformatf(
                 "weighted class %0d sent nothing once the strict classes were empty", 8 + i));
      end
      finish();
    endtask
  endclass

  // Port 4 is strict, ports 0 to 3 are weighted with packets of 32 to 72
  // beats, and the egress stream is the bottleneck. While port 4 stays
  // pending, one lower packet may pass only if the window holds at most
  // EG_PASS_BEATS beats with it, so none of these lower packets starts between
  // two packets of port 4 while it is backlogged. A lone packet of an idle
  // port 4 follows at most the EG_WINDOW_BEATS + 71 beats that the window
  // held when it became pending, and EG_PASS_BEATS more, of lower ports.
  class test_strict_priority_port extends sht_sched_test;
    localparam int STRICT_PORT = 4;
    localparam int EG_WINDOW_BEATS = 16;
    localparam int EG_PASS_BEATS = 8;
    localparam int WAKE_BEATS = EG_WINDOW_BEATS + 71 + EG_PASS_BEATS;
    localparam int LONE_PACKETS = 30;
    longint beat_cycle[$];
    int beat_port[$];
    bit beat_first[$];
    int beat_id[$];
    bit watching;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 6_000_000;
    endfunction

    task automatic watch();
      bit open[6];
      while (watching) begin
        @(posedge env.ctl.clk);
        if (env.eg_vif.tvalid !== 1'b1 || env.eg_vif.tready !== 1'b1) continue;
        begin
          int port = env.eg_vif.tdest;
          beat_cycle.push_back(cycle);
          beat_port.push_back(port);
          beat_first.push_back(!open[port]);
          beat_id.push_back(int'(env.eg_vif.tdata[63:32]));
          open[port] = !env.eg_vif.tlast;
        end
      end
    endtask

    virtual task body();
      longint t0;
      longint t1;
      int lone_ids[$];
      int lone_queue = first_queue(32) + 2;
      int steady_pairs = 0;
      int steady_failed = 0;
      int wake_failed = 0;
      int worst_wake = 0;
      int most_between = 0;
      longint previous_first = -1;
      int previous_id = -1;
      int lower_starts = 0;
      int long_starts = 0;
      setup_standard(12000);
      for (int p = 0; p < 6; p++) begin
        set_port(p, p == STRICT_PORT, 1'b0, 2000);
        env.firmware.set_credit_init(p, CREDIT_UNLIMITED);
      end
      env.firmware.commit();
      env.egress.tready_low_percent = 75;
      for (int p = 0; p < 4; p++) feed_class(8 * p, 2, 10, 4096, 9216);
      feed_class(32, 2, PORT_FEED_DEPTH, 512, 1500);
      start_feeder();
      watching = 1;
      fork
        watch();
      join_none
      env.wait_cycles(int'(WARMUP));
      t0 = cycle;
      env.wait_cycles(60000);
      t1 = cycle;

      // port 4 idle, then single packets at random times
      feed_class(32, 2, 0);
      env.wait_cycles(20000);
      for (int i = 0; i < LONE_PACKETS; i++) begin
        sht_packet lone = env.make(1, 1, lone_queue, $urandom_range(1500, 512));
        lone_ids.push_back(int'(lone.id));
        env.send(lone);
        env.wait_cycles($urandom_range(3000, 2000));
      end
      stop_feeding();
      env.egress.tready_low_percent = 0;
      wait_egress();
      watching = 0;

      // steady state: lower packets starting between two of port 4
      foreach (beat_cycle[i]) begin
        if (beat_cycle[i] < t0 || beat_cycle[i] >= t1 || !beat_first[i]) continue;
        if (beat_port[i] != STRICT_PORT) begin
          int id = beat_id[i];
          lower_starts++;
          if (!env.ledger.sent.exists(id) || env.ledger.sent[id].beats > EG_PASS_BEATS)
            long_starts++;
          continue;
        end

        // port 4 pending from the launch of its previous packet to this one
        if (previous_first >= 0 &&
            sht_sched_backlogged(LEVEL_PORT, STRICT_PORT, sht_sched_launch_floor(previous_id),
                                 beat_cycle[i])) begin
          steady_pairs++;
          if (lower_starts > most_between) most_between = lower_starts;
          if (lower_starts > 1 || long_starts > 0) begin
            steady_failed++;
            if (steady_failed <= 10)
              $display("note: %0d lower packets, %0d of them over %0d beats, started between cycles %0d and %0d",
                       lower_starts, long_starts, EG_PASS_BEATS, previous_first, beat_cycle[i]);
          end
        end
        previous_first = beat_cycle[i];
        previous_id = beat_id[i];
        lower_starts = 0;
        long_starts = 0;
      end
      $display(
          "strict port %0d: %0d consecutive packets while backlogged, at most %0d lower packets between two, %0d over 1",
          STRICT_PORT, steady_pairs, most_between, steady_failed);
      tb_check(steady_pairs > 100, $sformatf(
               "port %0d was backlogged for only %0d consecutive packets", STRICT_PORT, steady_pairs));
      tb_check(steady_failed == 0, $sformatf(
               "%0d times a lower packet passed strict port %0d against the pass rule",
               steady_failed,
               STRICT_PORT
               ));

      // waking: lower beats from the lone packet's certain enqueue to its first beat
      foreach (lone_ids[k]) begin
        longint from = sht_sched_in_queue_from(lone_ids[k]);
        longint first = -1;
        int lower_beats = 0;
        foreach (beat_cycle[i]) begin
          if (beat_cycle[i] < from) continue;
          if (beat_port[i] == STRICT_PORT) begin
            first = beat_cycle[i];
            break;
          end
          lower_beats++;
        end
        tb_check(from >= 0 && first >= 0, $sformatf(
                 "lone packet %0d of port %0d never seen at egress", lone_ids[k], STRICT_PORT));
        if (lower_beats > worst_wake) worst_wake = lower_beats;
        if (lower_beats > WAKE_BEATS) begin
          wake_failed++;
          $display("note: lone packet %0d in its queue from cycle %0d, first beat at %0d after %0d lower beats",
                   lone_ids[k], from, first, lower_beats);
        end
      end
      $display("strict port %0d waking: at most %0d lower beats ahead of its packet, bound %0d",
               STRICT_PORT, worst_wake, WAKE_BEATS);
      tb_check(wake_failed == 0, $sformatf(
               "%0d lone packets of strict port %0d waited behind more than %0d lower beats",
               wake_failed,
               STRICT_PORT,
               WAKE_BEATS
               ));
      finish();
    endtask
  endclass

  // Class 2 of port 0 is lossless and paused again and again. Class 3 is lossy
  // and its pause bit toggles too, which it must ignore. Port 0's credit is
  // kept at 80 beats so that launches are bounded by the credits returned.
  class test_pause_gating extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int lossless_class = 2;
      int lossy_class = 3;
      int edges = 0;
      setup_standard(12000);
      env.firmware.set_class_mode(0, 8'(1 << lossless_class));
      env.firmware.set_credit_init(0, 80);
      env.firmware.commit();
      for (int c = 0; c < 4; c++) feed_class(c, 2, 30);
      start_feeder();
      env.wait_cycles(int'(WARMUP));
      for (int round = 0; round < 8; round++) begin
        longint rise, fall, resumed;
        longint drained_before, drained_after;
        int launched;
        int late;
        longint lossy_bytes;
        env.egress.pause_vector[lossless_class] = 1'b1;
        env.egress.pause_vector[lossy_class] = 1'b1;
        do @(posedge env.ctl.clk); while (env.eg_vif.pfc_pause[lossless_class] !== 1'b1);
        rise = cycle;
        env.wait_cycles(1000);
        drained_before = env.egress.mac[0].drained_wire_bytes;
        env.wait_cycles($urandom_range(3000, 6000));
        drained_after = env.egress.mac[0].drained_wire_bytes;
        env.egress.pause_vector[lossless_class] = 1'b0;
        env.egress.pause_vector[lossy_class] = 1'b0;
        do @(posedge env.ctl.clk); while (env.eg_vif.pfc_pause[lossless_class] !== 1'b0);
        fall = cycle;
        env.wait_cycles($urandom_range(3000, 6000));
        edges += 2;

        // no launch of the paused class from rise + PAUSE_LAT to the fall
        late = sht_sched_check_pause(lossless_class, rise, fall, launched);
        tb_check(late == 0, $sformatf(
                 "%0d packets of paused class %0d launched from cycle %0d (pause rose at %0d, fell at %0d)",
                 late,
                 lossless_class,
                 rise + PAUSE_LAT,
                 rise,
                 fall
                 ));

        // the other classes keep the port at its line rate
        tb_check(
            real'(drained_after - drained_before) >= 0.99 * env.egress.mac[0].bytes_per_cycle *
                 real'(fall - rise - 1000) - 9236.0,
            $sformatf(
            "port 0 drained %0d bytes in %0d cycles while class %0d was paused",
            drained_after - drained_before,
            fall - rise - 1000,
            lossless_class
            ));
        lossy_bytes = sht_sched_bytes(LEVEL_CLASS, lossy_class, rise + 1000, fall);
        tb_check(lossy_bytes > 0, $sformatf(
                 "lossy class %0d sent nothing while its pause bit was set", lossy_class));
        resumed = sht_sched_bytes(LEVEL_CLASS, lossless_class, fall, fall + 3000);
        tb_check(resumed > 0, $sformatf(
                 "class %0d sent nothing in the 3000 cycles after its pause fell at %0d",
                 lossless_class,
                 fall
                 ));
        $display(
            "pause round %0d: rose %0d, fell %0d, %0d packets of class %0d launched before the pause took effect",
            round, rise, fall, launched, lossless_class);
      end
      tb_check(edges == 16, "pause edges missing");
      finish();
    endtask
  endclass

  // Class and port CIR and PIR, each over full windows. A window is judged
  // once the packets queued at its end have left, so every check waits for
  // the drain at the end of the test.
  class test_shaper_rates extends sht_sched_test;
    string phase_name[$];
    int phase_level[$];
    int phase_index[$];
    int phase_bucket[$];
    longint phase_from[$];
    longint phase_to[$];

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 6_000_000;
    endfunction

    task automatic window(string what, int level, int index, int bucket);
      longint t0;
      longint t1;
      env.wait_cycles(int'(WARMUP));
      t0 = cycle;
      env.wait_cycles(int'(PHASE));
      t1 = cycle;
      phase_name.push_back(what);
      phase_level.push_back(level);
      phase_index.push_back(index);
      phase_bucket.push_back(bucket);
      phase_from.push_back(t0);
      phase_to.push_back(t1);
    endtask

    virtual task body();
      int shaped_class = 32;
      int shaped_port = 2;
      int port_cir = rate_field(8.0);
      int port_pir = rate_field(15.0);
      setup_standard(12000);
      set_class(shaped_class, 1'b0, 1'b1, 3000);
      set_class_shaper(shaped_class, rate_field(20.0), rate_field(50.0), 16000, 16000);
      set_port(shaped_port, 1'b0, 1'b1, 3000);
      set_port_shaper(shaped_port, port_cir, port_pir, 16000, 16000);
      env.firmware.commit();

      // With the egress stream the bottleneck, unshaped ports are always
      // eligible in the first pass and port 2 gets its CIR only. This phase
      // comes first because a port owes its CIR bucket whatever it sends in
      // the second pass, and the later phases leave port 2 far in debt. The
      // load of port 4 stays off the shaped class for the same reason.
      for (int p = 0; p < 5; p++)
        if (p != shaped_port) env.firmware.set_credit_init(p, CREDIT_UNLIMITED);
      env.firmware.commit();
      env.egress.tready_low_percent = 75;
      for (int p = 0; p < 5; p++)
        if (p != shaped_port) feed_class(8 * p + 2, 2, PORT_FEED_DEPTH, 512, 1500);
      feed_class(16, 2, 40);
      feed_class(17, 2, 40);
      start_feeder();
      window("port 2 at CIR beside ports in the first pass", LEVEL_PORT, shaped_port, RATE_CIR);

      // The other ports get their credits of 128 beats back once their MACs
      // have drained, so that no beat sent under the old credit is left out.
      for (int p = 0; p < 5; p++) if (p != shaped_port) feed_class(8 * p + 2, 2, 0);
      env.egress.tready_low_percent = 0;
      begin
        longint quiet_from = cycle;
        while (cycle - quiet_from < 1000) begin
          @(negedge env.ctl.clk);
          for (int p = 0; p < 5; p++)
            if (p != shaped_port && env.egress.mac[p].fifo_bytes.size() > 0) quiet_from = cycle;
        end
      end
      for (int p = 0; p < 5; p++)
        if (p != shaped_port) env.firmware.set_credit_init(p, 128);
      env.firmware.commit();

      // class 33 takes all it can, so the shaped class gets its CIR only;
      // port 2 meets no contention at launch and gets its PIR
      feed_class(shaped_class, 2, 40);
      feed_class(shaped_class + 1, 2, 40);
      window("class 32 at CIR beside a backlogged class", LEVEL_CLASS, shaped_class, RATE_CIR);
      phase_name.push_back("port 2 at PIR");
      phase_level.push_back(LEVEL_PORT);
      phase_index.push_back(shaped_port);
      phase_bucket.push_back(RATE_PIR);
      phase_from.push_back(phase_from[$]);
      phase_to.push_back(phase_to[$]);

      // alone, the shaped class uses the second pass up to its PIR
      feed_class(shaped_class + 1, 2, 0);
      window("class 32 at PIR alone", LEVEL_CLASS, shaped_class, RATE_PIR);

      // The other ports are shaped to a low CIR, so all of them spend the
      // window in the second pass, where port 2 has the largest quantum and is
      // held to its PIR.
      for (int p = 0; p < 5; p++)
        if (p != shaped_port) env.firmware.set_credit_init(p, CREDIT_UNLIMITED);
      env.egress.tready_low_percent = 75;
      for (int p = 0; p < 5; p++)
        if (p != shaped_port) feed_class(8 * p, 2, PORT_FEED_DEPTH, 512, 1500);
      for (int p = 0; p < 5; p++)
        if (p != shaped_port) begin
          set_port(p, 1'b0, 1'b1, 1000);
          set_port_shaper(p, rate_field(2.0), rate_field(100.0), 16000, 16000);
        end
      set_port(shaped_port, 1'b0, 1'b1, 8000);
      env.firmware.commit();
      window("port 2 at PIR beside ports in the second pass", LEVEL_PORT, shaped_port, RATE_PIR);
      env.wait_cycles(int'(SPAN_TAIL));

      // unshaped again, so the backlog drains before the checks
      stop_feeding();
      env.egress.tready_low_percent = 0;
      set_class(shaped_class, 1'b0, 1'b0, 3000);
      for (int p = 0; p < 5; p++) set_port(p, 1'b0, 1'b0, 3000);
      env.firmware.commit();
      wait_egress();
      foreach (phase_name[i]) begin
        if (!sht_sched_backlogged(phase_level[i], phase_index[i], phase_from[i], phase_to[i]))
          sht_sched_print_gaps(phase_level[i], phase_index[i], phase_from[i], phase_to[i]);
        check_rate(phase_name[i], phase_level[i], phase_index[i], phase_bucket[i], phase_from[i],
                   phase_to[i]);
      end
      finish();
    endtask
  endclass

  // shaper turned on, given a new rate and turned off by commits in traffic
  class test_shaper_commit extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int e = 32;
      longint t0;
      longint t1;
      longint bytes;
      real line = 100.0e9 / 8.0 / CLOCK_HZ;
      setup_standard(12000);
      feed_class(e, 2, 40);
      start_feeder();
      env.wait_cycles(5000);

      set_class(e, 1'b0, 1'b1, 3000);
      set_class_shaper(e, rate_field(10.0), rate_field(30.0), 12000, 12000);
      env.firmware.commit();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1);
      check_rate("shaper turned on at PIR 30 Gb/s", LEVEL_CLASS, e, RATE_PIR, t0, t1);

      set_class_shaper(e, rate_field(20.0), rate_field(45.0), 12000, 12000);
      env.firmware.commit();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1);
      check_rate("new PIR of 45 Gb/s", LEVEL_CLASS, e, RATE_PIR, t0, t1);

      // unshaped and alone, the class takes the port's line rate less the
      // wire overhead of its packets
      set_class(e, 1'b0, 1'b0, 3000);
      env.firmware.commit();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1, 50000);
      bytes = sht_sched_bytes(LEVEL_CLASS, e, t0, t1);
      $display("shaper off: class %0d sent %0.3f bytes per cycle, port line rate %0.3f", e,
               real'(bytes) / real'(t1 - t0), line);
      tb_check(real'(bytes) / real'(t1 - t0) > 0.95 * line, $sformatf(
               "class %0d sent %0.3f bytes per cycle with its shaper off",
               e,
               real'(bytes) / real'(t1 - t0)
               ));

      set_class(e, 1'b0, 1'b1, 3000);
      set_class_shaper(e, rate_field(5.0), rate_field(12.5), 12000, 12000);
      env.firmware.commit();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1);
      check_rate("shaper on again at PIR 12.5 Gb/s", LEVEL_CLASS, e, RATE_PIR, t0, t1);
      set_class(e, 1'b0, 1'b0, 3000);
      env.firmware.commit();
      finish();
    endtask
  endclass

  // strict and weighted modes switched by commits in traffic
  class test_sched_mode_commit extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic weights(int quanta[4]);
      for (int i = 0; i < 4; i++) begin
        set_queue_mode(i, 1'b0, quanta[i]);
        set_class(8 + i, 1'b0, 1'b0, quanta[i]);
      end
    endtask

    virtual task body();
      int rising[4] = '{250, 500, 750, 1000};
      int falling[4] = '{1000, 750, 500, 250};
      longint t0;
      longint t1;
      setup_standard(12000);
      weights(rising);
      env.firmware.commit();
      for (int i = 0; i < 4; i++) begin
        feed(i, 40, 64, 512);
        feed_class(8 + i, 2, 40, 64, 512);
      end
      start_feeder();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1);
      check_shares("weighted queues before the switch", LEVEL_QUEUE, 0, t0, t1);
      check_shares("weighted classes before the switch", LEVEL_CLASS, 1, t0, t1);

      set_queue_mode(3, 1'b1, 0);
      set_class(11, 1'b1, 1'b0, 0);
      env.firmware.commit();
      measure(t0, t1, 30000);
      check_strict("queue 3 made strict", LEVEL_QUEUE, 0, t0, t1, QUEUE_ALLOWANCE);
      check_strict("class 11 made strict", LEVEL_CLASS, 1, t0, t1, CLASS_ALLOWANCE);

      weights(falling);
      env.firmware.commit();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1);
      check_shares("weighted queues after the switch", LEVEL_QUEUE, 0, t0, t1);
      check_shares("weighted classes after the switch", LEVEL_CLASS, 1, t0, t1);
      finish();
    endtask
  endclass

  // Backlogged weighted queues of class 0 (port 0) and class 39 (port 4)
  // turn strict at one commit and weighted again, with new quanta, at the
  // next. A launch in cycle t + 1 of a commit in cycle t was selected under
  // the old modes, so strict precedence is judged for launches from t + 2 on
  // with no allowance, and the shares in every window from t + 1.
  class test_sched_mode_flip extends sht_sched_test;
    localparam int HIGH_CLASS = 39;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 6_000_000;
    endfunction

    task automatic queue_modes(bit strict[4], int quanta[4]);
      for (int i = 0; i < 4; i++) begin
        set_queue_mode(i, strict[i], quanta[i]);
        set_queue_mode(first_queue(HIGH_CLASS) + i, strict[i], quanta[i]);
      end
    endtask

    virtual task body();
      int falling[4] = '{1000, 750, 500, 250};
      int mixed[4] = '{500, 1000, 250, 750};
      bit two_strict[4] = '{1'b0, 1'b1, 1'b1, 1'b0};
      bit none_strict[4] = '{1'b0, 1'b0, 1'b0, 1'b0};
      longint strict_from;
      longint strict_to;
      longint shares_from;
      longint shares_to;
      setup_standard(12000);
      queue_modes(none_strict, falling);
      env.firmware.commit();
      for (int i = 0; i < 4; i++) begin
        feed(i, 40, 64, 512);
        feed(first_queue(HIGH_CLASS) + i, 40, 64, 512);
      end
      start_feeder();
      env.wait_cycles(int'(WARMUP));

      // queues 1 and 2 of each class strict, with every queue backlogged
      queue_modes(two_strict, falling);
      env.firmware.commit();
      strict_from = env.apb.last_commit_cycle + 2;
      env.wait_until(strict_from + 30000);
      strict_to = cycle;

      // and weighted again with new quanta
      queue_modes(none_strict, mixed);
      env.firmware.commit();
      shares_from = env.apb.last_commit_cycle + 1;
      env.wait_until(shares_from + SHARE_WINDOW + SHARE_WINDOW / 10);
      shares_to = cycle;
      env.wait_cycles(2000);

      // the model knows a packet once it has left, so judge after the drain
      stop_feeding();
      env.settle();
      check_strict_launched("queues 1 and 2 of class 0 made strict", LEVEL_QUEUE, 0, strict_from,
                            strict_to);
      check_strict_launched("queues 1 and 2 of class 39 made strict", LEVEL_QUEUE, HIGH_CLASS,
                            strict_from, strict_to);
      check_shares("class 0 weighted again", LEVEL_QUEUE, 0, shares_from, shares_to);
      check_shares("class 39 weighted again", LEVEL_QUEUE, HIGH_CLASS, shares_from, shares_to);
      finish();
    endtask
  endclass

  // Weighted classes 32, 33 and 34 of port 4 have backlogged queues when one
  // commit moves queue 263, which is strict, from the end of class 32's range
  // to the start of class 33's, and cuts class 34's range from eight queues to
  // four. From the commit on, queues 256 to 258 share class 32 by their
  // quanta, queue 263 holds off the other queues of class 33, the classes keep
  // their shares and queues 276 to 279 are never launched. A later commit
  // gives class 34 its eight queues back, so they drain.
  class test_sched_range_commit extends sht_sched_test;
    localparam int PORT = 4;
    localparam int MOVED_QUEUE = 263;
    localparam int CUT_FIRST = 276;
    localparam int CUT_QUEUES = 4;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 6_000_000;
    endfunction

    virtual task body();
      int class_quanta[3] = '{3000, 2000, 4000};
      int quanta_32[3] = '{1000, 2000, 3000};
      int quanta_34[4] = '{500, 1000, 1500, 2000};
      longint from;
      longint to;
      longint restored;
      int cut_launches = 0;
      setup_standard(12000);
      for (int c = 0; c < 3; c++) set_class(32 + c, 1'b0, 1'b0, class_quanta[c]);
      for (int i = 0; i < 3; i++) set_queue_mode(256 + i, 1'b0, quanta_32[i]);
      set_queue_mode(MOVED_QUEUE, 1'b1, 0);
      for (int i = 0; i < 4; i++) set_queue_mode(264 + i, 1'b0, 1000);
      for (int i = 0; i < 8; i++) set_queue_mode(272 + i, 1'b0, i < 4 ? quanta_34[i] : 1000);
      env.firmware.commit();
      for (int i = 0; i < 3; i++) feed(256 + i, 40, 64, 512);
      feed(MOVED_QUEUE, 40, 64, 512);
      for (int i = 0; i < 4; i++) feed(264 + i, 40, 64, 512);
      for (int i = 0; i < 8; i++) feed(272 + i, 40, 64, 512);
      start_feeder();
      env.wait_cycles(int'(WARMUP));

      // one commit moves queue 263 and shrinks class 34, every queue backlogged
      env.firmware.set_eclass(PORT, 0, 256, 7);
      env.firmware.set_eclass(PORT, 1, MOVED_QUEUE, 9);
      env.firmware.set_eclass(PORT, 2, 272, 4);
      for (int i = 0; i < CUT_QUEUES; i++) feed(CUT_FIRST + i, 0);
      env.firmware.commit();
      from = env.apb.last_commit_cycle + 1;
      env.wait_until(from + SHARE_WINDOW + SHARE_WINDOW / 10);
      to = cycle;
      env.wait_cycles(int'(SPAN_TAIL));

      // class 34 whole again, so the queues left out of it drain
      env.firmware.set_eclass(PORT, 2, 272, 8);
      env.firmware.commit();
      restored = env.apb.last_commit_cycle;

      // the model knows a packet once it has left, so judge after the drain
      stop_feeding();
      env.settle();
      check_shares("class shares, port 4, after the range commit", LEVEL_CLASS, PORT, from, to);
      check_shares("queue shares, class 32 without queue 263", LEVEL_QUEUE, 32, from, to);
      check_shares("queue shares, class 34 cut to four queues", LEVEL_QUEUE, 34, from, to);
      check_strict_launched("queue 263 strict in class 33", LEVEL_QUEUE, 33, from, to);
      for (int q = CUT_FIRST; q < CUT_FIRST + CUT_QUEUES; q++)
        cut_launches += sht_sched_queue_launches(q, from, restored);
      $display("queues %0d to %0d outside every range from cycle %0d to %0d: %0d launches",
               CUT_FIRST, CUT_FIRST + CUT_QUEUES - 1, from, restored, cut_launches);
      tb_check(cut_launches == 0, $sformatf(
               "%0d packets of queues outside every range launched after the commit", cut_launches));
      for (int q = CUT_FIRST; q < CUT_FIRST + CUT_QUEUES; q++)
        tb_check(sht_sched_bytes(LEVEL_QUEUE, q, restored, cycle) > 0, $sformatf(
                 "queue %0d sent nothing once its range was restored", q));
      tb_check(sht_sched_bytes(LEVEL_QUEUE, MOVED_QUEUE, from, to) > 0, $sformatf(
               "queue %0d sent nothing after it moved to class 33", MOVED_QUEUE));
      finish();
    endtask
  endclass

  // quanta far below the packet sizes, at queue level on port 0 and at
  // class level on port 4
  class test_sched_small_quantum extends sht_sched_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queue_quanta[3] = '{64, 128, 256};
      int class_quanta[3] = '{100, 200, 300};
      longint t0;
      longint t1;
      setup_standard(12000);
      for (int i = 0; i < 3; i++) begin
        set_queue_mode(i, 1'b0, queue_quanta[i]);
        set_class(32 + i, 1'b0, 1'b0, class_quanta[i]);
      end
      env.firmware.commit();
      for (int i = 0; i < 3; i++) begin
        feed(i, 40, 64, 1500);
        feed_class(32 + i, 2, 40, 64, 1500);
      end
      start_feeder();
      env.wait_cycles(int'(WARMUP));
      measure(t0, t1, SHARE_WINDOW + SHARE_WINDOW / 5);
      check_shares("queue shares with quanta below the packet size", LEVEL_QUEUE, 0, t0, t1);
      check_shares("class shares with quanta below the packet size", LEVEL_CLASS, 4, t0, t1);
      finish();
    endtask
  endclass

  // Every queue of the block is in a class and backlogged, and every port runs
  // at line rate. Queues are spread over the ports in proportion to their
  // rates, so every queue sends about 77 packets in a window, and packets of
  // PACKET_BYTES with a quantum of the same size make every round exact. A
  // share then moves by at most one packet in a window, 1.3% of the weight.
  class test_sched_1024_queues extends sht_sched_test;
    localparam int PACKET_BYTES = 96;
    localparam int QUEUE_QUANTUM = PACKET_BYTES;
    localparam int FEED_DEPTH = 8;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int port_queues[6] = '{122, 122, 122, 122, 488, 48};
      int port_order[6] = '{0, 1, 2, 3, 4, 5};
      int base = 0;
      longint t0, t1;
      longint start_bytes[6];
      longint end_bytes[6];
      longint window = SHARE_WINDOW;
      int idle_queues = 0;
      int thin_queues = 0;
      env.firmware.set_pool(0, 40000);
      for (int pool = 1; pool < 4; pool++) env.firmware.set_pool(pool, 4000);

      // the seed picks the order of the ports' ranges and each queue's depth
      port_order.shuffle();
      foreach (port_order[i])
        for (int c = 0; c < 8; c++) begin
          int p = port_order[i];
          int count = port_queues[p] / 8 + (c < port_queues[p] % 8 ? 1 : 0);
          env.firmware.set_eclass(p, c, base, count);
          base += count;
        end
      for (int q = 0; q < 1024; q++)
        env.firmware.set_queue(q, 0, 200, 0, 0, 1'b0, QUEUE_QUANTUM);
      env.firmware.commit();
      tb_check(base == 1024, $sformatf("class ranges cover %0d queues", base));
      for (int q = 0; q < 1024; q++)
        feed(q, $urandom_range(FEED_DEPTH + 4, FEED_DEPTH), PACKET_BYTES, PACKET_BYTES);
      start_feeder();
      env.wait_cycles(int'(WARMUP));
      t0 = cycle;
      for (int p = 0; p < 6; p++) start_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      env.wait_cycles(int'(window + window / 5));
      t1 = cycle;
      for (int p = 0; p < 6; p++) end_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      env.wait_cycles(2000);

      // the model knows a packet once it has left, so judge after the drain
      stop_feeding();
      env.finish_traffic();
      for (int p = 0; p < 6; p++) begin
        real gbps = real'(end_bytes[p] - start_bytes[p]) * 8.0 /
            (real'(t1 - t0) / CLOCK_HZ) / 1.0e9;
        $display("port %0d: %0.2f Gb/s on the wire, line rate %0.0f", p, gbps, port_rate_gbps(p));
        tb_check(gbps >= 0.995 * port_rate_gbps(p), $sformatf(
                 "port %0d at %0.2f Gb/s with 1,024 queues backlogged, line rate %0.0f",
                 p,
                 gbps,
                 port_rate_gbps(
                     p
                 )
                 ));
      end
      for (int q = 0; q < 1024; q++) begin
        if (sht_sched_bytes(LEVEL_QUEUE, q, t0, t1) == 0) idle_queues++;
        if (!sht_sched_backlogged(LEVEL_QUEUE, q, t0, t1)) begin
          thin_queues++;
          if (thin_queues <= 8) sht_sched_print_gaps(LEVEL_QUEUE, q, t0, t1);
        end
      end
      $display("1,024 queues: %0d sent nothing in the window, %0d not certainly backlogged",
               idle_queues, thin_queues);
      tb_check(idle_queues == 0, $sformatf("%0d backlogged queues were never launched", idle_queues
               ));
      tb_check(thin_queues == 0, $sformatf(
               "%0d queues not certainly backlogged, the load did not hold", thin_queues));
      for (int e = 0; e < 48; e++)
        check_shares($sformatf("queue shares, class %0d", e), LEVEL_QUEUE, e, t0, t1, window);
      expect_no_drops();
    endtask
  endclass

  // reset in traffic with shapers, strict and weighted classes configured
  class test_sched_reset extends test_reset_mid_traffic;
    sht_sched_test helper;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      helper  = new(test_name, environment);
      timeout = 4_000_000;
    endfunction

    task automatic configure();
      setup_standard(12000);
      helper.set_class(8, 1'b1, 1'b0, 0);
      helper.set_class(9, 1'b0, 1'b0, 2000);
      helper.set_class(10, 1'b0, 1'b0, 2000);
      helper.set_class(32, 1'b0, 1'b1, 3000);
      helper.set_class_shaper(32, rate_field(5.0), rate_field(10.0), 4_000_000, 4_000_000);
      env.firmware.commit();
    endtask

    virtual task body();
      longint commit_cycle;
      longint over_from = -1;
      longint over_bytes;
      longint t0;
      longint t1;
      int sizes[$];
      real load[6] = '{0.7, 0.7, 0.7, 0.7, 0.7, 0.7};
      real rate = 10.0e9 / 8.0 / CLOCK_HZ;

      // the shaped class idles long enough to fill its PIR bucket
      configure();
      env.wait_cycles(100000);
      helper.feed_class(8, 2, 20);
      helper.feed_class(9, 2, 20);
      helper.feed_class(32, 2, 20);
      helper.start_feeder();
      traffic_until_reset(3000, load, sizes);
      helper.stop_feeding();
      reset_in_traffic(1'b0);

      // after reset every bucket starts at 0 and the class gets only its rate
      helper.rebase();
      configure();
      commit_cycle = env.apb.last_commit_cycle;
      helper.feed_class(8, 2, 20);
      helper.feed_class(9, 2, 20);
      helper.feed_class(10, 2, 20);
      helper.feed_class(32, 2, 40);
      helper.measure(t0, t1, 30000);
      for (longint t = commit_cycle + 500; t <= t1; t += 500) begin
        longint bytes = sht_sched_bytes(LEVEL_CLASS, 32, commit_cycle, t);
        if (real'(bytes) > rate * real'(t - commit_cycle) + 9216.0 && over_from < 0) begin
          over_from  = t;
          over_bytes = bytes;
        end
      end
      tb_check(over_from < 0, $sformatf(
               "class 32 sent %0d bytes in the %0d cycles after the commit that followed reset, PIR allows %0.0f",
               over_bytes,
               over_from - commit_cycle,
               rate * real'(over_from - commit_cycle)
               ));
      helper.check_strict("strict class 8 after reset", LEVEL_CLASS, 1, t0, t1, CLASS_ALLOWANCE);
      helper.stop_feeding();
      helper.set_class(32, 1'b0, 1'b0, 3000);
      env.firmware.commit();
      env.finish_traffic();
    endtask
  endclass

  // a history of the toggled shaper's buckets that the launches seen so far
  // allow, kept as an upper and a lower bucket
  class sht_shaper_history;
    longint launch;
    longint base_high;
    longint base_low;
    bit charged_high;
    bit charged_low;
    bit first;
  endclass

  // Port 4 alone, strict at every level, with a credit of 72 beats and only
  // 9,216-byte packets. Each launch waits for the 72nd credit the test returns
  // after the last packet drained, so the test sets the cycle from which the
  // port may launch and every packet starts on an idle egress stream, 9 to 13
  // cycles after its launch (Block constants). Rounds of commits switch
  // SHAPER_EN of the port (+LEVEL=port, the default) or of class 32
  // (+LEVEL=class) with CIR = PIR = 1 byte per cycle and bursts of 1,000
  // bytes, with launches due in cycles around t + 1 of the commits. Each
  // packet is judged as it leaves against the bucket arithmetic of the
  // Shapers section, in every history the egress beats leave open.
  class test_shaper_enable_commit extends sht_sched_test;
    localparam int PORT = 4;
    localparam int ECLASS = 32;
    localparam int LENGTH = 9216;
    localparam int BEATS = 72;
    localparam int RATE_FIELD = 32'h1_0000;
    localparam int BURST = 1000;
    localparam longint RATE = 65536;
    localparam longint CAP = longint'(BURST) * 65536;
    localparam longint CHARGE = longint'(LENGTH) * 65536;
    localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
    localparam int SPEC_CREDIT_LAT = 3;
    localparam int SPEC_LAUNCH_EG_MIN = 9;
    localparam int SPEC_LAUNCH_EG_MAX = 13;
    // a port waits for its next selection for up to 8 cycles (Deficit round robin)
    localparam int SELECT_WAIT = 8;
    localparam int MAX_HISTORIES = 64;
    localparam int RELAX_BACK = 3;
    localparam int DRAIN_LIMIT = 40000;

    bit class_level;
    bit trace;
    int rounds = 12;
    bit watching;
    bit stalled;
    longint rates_from;

    // seen on port 4
    longint returns[$];
    longint firsts[$];
    longint lasts[$];
    int ids[$];
    int lengths[$];
    int other_beats;

    // commits of the run, the rates commit first
    longint commit_first[$];
    bit commit_on[$];

    // commits aimed at a launch: round, direction, first active cycle, packet due
    int aim_round[$];
    bit aim_on[$];
    longint aim_first[$];
    int aim_packet[$];

    // judge: open histories, those before each packet, launch cycles left
    // open per packet, and failures
    sht_shaper_history states[$];
    sht_shaper_history saved[$];
    int saved_from[$];
    int saved_count[$];
    int judged;
    longint judged_lo[$];
    longint judged_hi[$];
    int failures;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 3_000_000;
    endfunction

    function longint max2(longint a, longint b);
      return a > b ? a : b;
    endfunction

    function longint min2(longint a, longint b);
      return a < b ? a : b;
    endfunction

    // monitor

    task automatic watch();
      bit open = 0;
      int bytes = 0;
      while (watching) begin
        @(posedge env.ctl.clk);
        if (env.eg_vif.credit_return[PORT] === 1'b1) returns.push_back(cycle);
        if (env.eg_vif.tvalid !== 1'b1 || env.eg_vif.tready !== 1'b1) continue;
        if (env.eg_vif.tdest != PORT) begin
          other_beats++;
          continue;
        end
        if (!open) begin
          firsts.push_back(cycle);
          ids.push_back(int'(env.eg_vif.tdata[63:32]));
          bytes = 0;
        end
        bytes += $countones(env.eg_vif.tkeep);
        open = env.eg_vif.tlast !== 1'b1;
        if (!open) begin
          lasts.push_back(cycle);
          lengths.push_back(bytes);
        end
      end
    endtask

    // stimulus

    task automatic set_enable(bit on);
      if (class_level) set_class(ECLASS, 1'b1, on, 0);
      else set_port(PORT, 1'b1, on, 0);
    endtask

    // the commit is noted as its write completes, before COMMIT_DONE
    task automatic commit(bit on);
      env.apb.write(REG_COMMIT, 32'h1);
      env.firmware.note_commit();
      commit_first.push_back(env.apb.last_commit_cycle);
      commit_on.push_back(on);
      env.firmware.wait_commit_done();
    endtask

    // the last packet has left, its 72 credits are withheld, and it is judged
    task automatic await_drained();
      longint from = cycle;
      if (stalled) return;
      while (env.egress.mac[PORT].owed < BEATS && cycle - from < DRAIN_LIMIT)
        @(negedge env.ctl.clk);
      if (env.egress.mac[PORT].owed < BEATS) begin
        tb_error($sformatf("port %0d: packet %0d not drained %0d cycles after cycle %0d", PORT,
                           firsts.size(), DRAIN_LIMIT, from));
        stalled = 1;
      end
      judge_pending();
    endtask

    task automatic release_early();
      if (stalled) return;
      env.egress.mac[PORT].release_credits(BEATS - 1);
      while (env.egress.mac[PORT].grants > 0) @(negedge env.ctl.clk);
      env.wait_cycles(2);
    endtask

    // The MAC drives its pulses at the falling edge, so a credit handed over
    // at a rising edge goes out in the cycle that edge starts.
    task automatic return_last(longint at);
      if (stalled) return;
      if (at < cycle + 2) at = cycle + 2;
      env.wait_until(at - 1);
      @(posedge env.ctl.clk);
      env.egress.mac[PORT].release_credits(1);
    endtask

    // COMMIT written from the falling edge of cycle k - 1 completes in k + 1,
    // and the last credit returned in cycle k - 1 + phase lets the next
    // packet launch from cycle k + 2 + phase, phase cycles after t + 1
    task automatic commit_aimed(int r, bit on, int phase, longint k, output longint first_active);
      first_active = -1;
      if (stalled) return;
      set_enable(on);
      if (k < cycle + 8) k = cycle + 8;
      aim_round.push_back(r);
      aim_on.push_back(on);
      aim_packet.push_back(firsts.size());
      fork
        begin
          env.wait_until(k - 1);
          commit(on);
        end
        return_last(k - 1 + phase);
      join
      first_active = env.apb.last_commit_cycle;
      aim_first.push_back(first_active);
      $display("round %0d: SHAPER_EN %0d from cycle %0d, packet %0d due %0d cycles after t + 1",
               r, on, first_active, aim_packet[$], phase);
    endtask

    function int other_phase();
      int choices[5] = '{-2, -1, 1, 2, 3};
      return choices[$urandom_range(4)];
    endfunction

    task automatic round(int r);
      int phase_on = (r % 4 == 0 || r % 4 == 2) ? 0 : other_phase();
      int phase_off = (r % 4 == 1 || r % 4 == 2) ? 0 : other_phase();
      longint spread;
      longint first_active;

      // enabled at a launch
      await_drained();
      release_early();
      commit_aimed(r, 1'b1, phase_on, cycle + 8, first_active);

      // next packet soon, then one at a random time, mostly with the buckets in debt
      await_drained();
      release_early();
      return_last(cycle + $urandom_range(1500, 4));
      await_drained();
      release_early();
      return_last(cycle + $urandom_range(9000, 4));

      // disabled at a launch, with the buckets back at zero or above
      await_drained();
      release_early();
      env.wait_until(settled_from(1'b0) + 20 + $urandom_range(300));
      commit_aimed(r, 1'b0, phase_off, cycle + 8, first_active);

      // enabled again after a random spread, the next packet due soon after
      await_drained();
      release_early();
      spread = phase_off == 0 ? $urandom_range(7000, 800) : $urandom_range(12000, 800);
      commit_aimed(r, 1'b1, $urandom_range(400, 1), first_active + spread - 2, first_active);

      // disabled once that packet has left, then one unshaped packet
      await_drained();
      if (stalled) return;
      env.wait_cycles($urandom_range(3000));
      set_enable(1'b0);
      commit(1'b0);
      env.egress.mac[PORT].release_credits(BEATS);

      // buckets at their cap in every open history before the next round
      await_drained();
      env.wait_until(settled_from(1'b1) + 20 + $urandom_range(300));
    endtask

    // specification arithmetic

    function bit enabled_at(longint c);
      bit on = 0;
      foreach (commit_first[i]) if (commit_first[i] <= c) on = commit_on[i];
      return on;
    endfunction

    function longint next_commit(longint c);
      foreach (commit_first[i]) if (commit_first[i] > c) return commit_first[i];
      return NEVER;
    endfunction

    // Each cycle a bucket gains its rate and is capped, and a launch in L
    // takes its bytes off the values of L + 2 on (Shapers). Values are in
    // 8.16 fixed point.
    function longint bucket_at(sht_shaper_history h, longint c, bit low);
      longint base = low ? h.base_low : h.base_high;
      longint v;
      if (c <= h.launch + 1) return base;
      v = min2(base + RATE, CAP);
      if (low ? h.charged_low : h.charged_high) v -= CHARGE;
      return min2(v + (c - h.launch - 2) * RATE, CAP);
    endfunction

    function longint recovered(sht_shaper_history h, bit low);
      longint v = bucket_at(h, h.launch + 2, low);
      if (v >= 0) return h.launch + 2;
      return h.launch + 2 + (RATE - 1 - v) / RATE;
    endfunction

    // Within the shaper for a launch in c when the buckets are non-negative
    // in c - 1. The launch in t + 1 of a commit in t was selected under the
    // old configuration, so the loose reading asks it only when both cycles
    // have the shaper enabled and the strict one when either has. The loose
    // reading takes the upper bucket and the strict one the lower.
    function bit in_shaper(sht_shaper_history h, longint c, bit strict);
      bit at_select = enabled_at(c - 1);
      bit at_launch = enabled_at(c);
      bit applies = strict ? (at_select || at_launch) : (at_select && at_launch);
      return !applies || bucket_at(h, c - 1, strict) >= 0;
    endfunction

    // a port never launches in consecutive cycles, nor in the two after a
    // launch while its shaper is enabled (Port level, Shapers)
    function longint spacing(sht_shaper_history h, longint c, bit strict);
      bit on = strict ? (enabled_at(c - 1) || enabled_at(c)) : (enabled_at(c - 1) && enabled_at(c));
      if (h.first) return -NEVER;
      return h.launch + ((!class_level && on) ? 3 : 2);
    endfunction

    function bit may_launch(sht_shaper_history h, longint c, longint credit_from);
      return c >= credit_from && c >= spacing(h, c, 1'b0) && in_shaper(h, c, 1'b0);
    endfunction

    function longint earliest(sht_shaper_history h, longint credit_from, longint limit);
      longint c = max2(credit_from, h.first ? rates_from : h.launch + 2);
      for (int guard = 0; guard < 1000 && c <= limit; guard++) begin
        if (may_launch(h, c, credit_from)) return c;
        if (!in_shaper(h, c, 1'b0)) c = max2(c + 1, min2(recovered(h, 1'b0) + 1, next_commit(c)));
        else c++;
      end
      return limit + 1;
    endfunction

    // last cycle up to x after the launch in which the class could not be
    // selected, its shaper enabled and its lower bucket negative
    function longint last_negative(sht_shaper_history h, longint x);
      longint low = h.base_low < 0 ? h.launch + 1 : h.launch + 2;
      longint c = min2(x, recovered(h, 1'b1) - 1);
      while (c >= low) begin
        int index = -1;
        foreach (commit_first[i]) if (commit_first[i] <= c) index = i;
        if (index < 0) return -1;
        if (commit_on[index]) return c;
        c = commit_first[index] - 1;
      end
      return -1;
    endfunction

    // A commit drops every held selection, and a launch in t + 1 may still
    // come from one made before it (Commit and the scheduler). The
    // specification gives no time for the selection after a commit, so a
    // launch from t + 1 of a commit that came after the last launch has no
    // latest cycle. A class whose buckets go negative loses its held
    // selection (Class level).
    function longint selection_ready(sht_shaper_history h, longint c, longint queued_from);
      longint ready = queued_from + SELECT_WAIT;
      if (!h.first) ready = max2(ready, h.launch + 1 + SELECT_WAIT);
      foreach (commit_first[i])
      if (commit_first[i] > h.launch && commit_first[i] <= c) return NEVER;
      if (class_level) begin
        longint low = last_negative(h, c - 1);
        if (low >= 0) ready = max2(ready, low + 1 + SELECT_WAIT);
      end
      return ready;
    endfunction

    // first cycle in which the port is eligible and must launch, as the only
    // backlogged port, with a held selection, credits and room in the window
    function longint must_by(sht_shaper_history h, longint credit_from, longint queued_from,
                             longint limit);
      longint c = max2(credit_from, h.first ? rates_from : h.launch + 2);
      for (int guard = 0; guard < 1000 && c <= limit; guard++) begin
        longint ready;
        if (c < spacing(h, c, 1'b1)) begin
          c++;
          continue;
        end
        if (!in_shaper(h, c, 1'b1)) begin
          c = max2(c + 1, min2(recovered(h, 1'b1) + 1, next_commit(c)));
          continue;
        end
        ready = selection_ready(h, c, queued_from);
        if (c < ready) begin
          c = ready;
          continue;
        end
        return c;
      end
      return limit + 1;
    endfunction

    // A history holds an upper and a lower bucket, equal unless a failure
    // was judged again. In that case a launch next to a commit is charged in
    // the lower bucket when either cycle has the shaper enabled and in the
    // upper one when both have.
    function void extend(ref sht_shaper_history next[$], input sht_shaper_history h,
                         input longint c, input bit relax);
      sht_shaper_history n = new();
      bit at_select = enabled_at(c - 1);
      bit at_launch = enabled_at(c);
      n.launch = c;
      n.base_high = bucket_at(h, c + 1, 1'b0);
      n.base_low = bucket_at(h, c + 1, 1'b1);
      n.charged_high = relax ? at_select && at_launch : at_select;
      n.charged_low = relax ? at_select || at_launch : at_select;
      n.first = 0;

      // histories of one launch cycle merge into the span of their buckets
      foreach (next[i])
      if (next[i].launch == n.launch && next[i].charged_high == n.charged_high &&
          next[i].charged_low == n.charged_low) begin
        next[i].base_high = max2(next[i].base_high, n.base_high);
        next[i].base_low  = min2(next[i].base_low, n.base_low);
        return;
      end
      next.push_back(n);
    endfunction

    function string describe(sht_shaper_history h);
      if (h.first) return "no launch before";
      return $sformatf("last launch %0d %s, bucket %0d bytes in cycle %0d", h.launch,
                       h.charged_low ? "charged" : "not charged",
                       bucket_at(h, h.launch + 2, 1'b1) / 65536, h.launch + 2);
    endfunction

    // The histories the launch of packet n leaves open. A launch that no
    // history allows fails when told to report, and the histories go on from
    // every cycle the first beat leaves for it.
    function void step(int n, ref sht_shaper_history states[$], input bit tell, input bit relax,
                       output bit ok, output longint open_low, output longint open_high);
      sht_shaper_history next[$];
      longint credit_from = -NEVER;
      longint low = firsts[n] - SPEC_LAUNCH_EG_MAX;
      longint high = firsts[n] - SPEC_LAUNCH_EG_MIN;
      longint queued_from = sht_sched_in_queue_from(ids[n]);
      open_low  = NEVER;
      open_high = -NEVER;
      if (n > 0)
        credit_from = returns.size() >= BEATS * n ? returns[BEATS*n-1] + SPEC_CREDIT_LAT : NEVER;

      foreach (states[i]) begin
        longint must = n == 0 ? high + 1 : must_by(states[i], credit_from, queued_from, high);
        for (longint c = low; c <= high; c++)
        if (c <= must && may_launch(states[i], c, credit_from)) begin
          extend(next, states[i], c, relax);
          open_low  = min2(open_low, c);
          open_high = max2(open_high, c);
        end
      end

      ok = next.size() > 0;
      if (tell)
        tb_check(ok, $sformatf(
                 "packet %0d (id %0d) of port %0d: first beat at cycle %0d, so launched in cycles %0d to %0d, which the specification does not allow",
                 n, ids[n], PORT, firsts[n], low, high));
      if (!ok) begin
        foreach (states[i]) begin
          if (tell && i < 3) begin
            longint must = must_by(states[i], credit_from, queued_from, NEVER / 2);
            longint from = earliest(states[i], credit_from, NEVER / 2);
            string latest = must >= NEVER / 4 ? "no latest cycle" : $sformatf(
                "by cycle %0d, first beat by %0d", must, must + SPEC_LAUNCH_EG_MAX);
            $display("  expected: launch from cycle %0d, first beat from %0d, %s (credits from %0d, SHAPER_EN %0d in cycle %0d, %s); seen first beat %0d",
                     from, from + SPEC_LAUNCH_EG_MIN, latest, credit_from, enabled_at(high), high,
                     describe(states[i]), firsts[n]);
          end
          for (longint c = low; c <= high; c++)
          if (c >= credit_from && (states[i].first || c >= states[i].launch + 2))
            extend(next, states[i], c, relax);
        end
        if (next.size() == 0) extend(next, states[0], high, relax);
      end
      if (next.size() > MAX_HISTORIES) begin
        tb_error($sformatf("%0d bucket histories open at packet %0d, more than the judge keeps",
                           next.size(), n));
        while (next.size() > MAX_HISTORIES) void'(next.pop_back());
      end
      states = next;
    endfunction

    function void judge_start();
      sht_shaper_history start = new();
      start.launch = rates_from - 2;
      start.base_high = 0;
      start.base_low = 0;
      start.charged_high = 0;
      start.charged_low = 0;
      start.first = 1;
      states.delete();
      states.push_back(start);
    endfunction

    // Packets are judged once they have left. After a failure the launches
    // from RELAX_BACK packets before it are judged again with either charge
    // next to a commit, so the failure's charge does not fail the packets
    // after it too.
    function void judge_pending();
      while (judged < lasts.size()) begin
        int n = judged;
        bit ok;
        longint open_low;
        longint open_high;
        tb_check(lengths[n] == LENGTH, $sformatf(
                 "packet %0d of port %0d has %0d bytes, %0d sent", n, PORT, lengths[n], LENGTH));
        if (n > 0)
          tb_check(lasts[n-1] < firsts[n] - SPEC_LAUNCH_EG_MAX, $sformatf(
                   "packet %0d of port %0d starts at cycle %0d with the stream busy to cycle %0d",
                   n, PORT, firsts[n], lasts[n-1]));
        tb_check(sht_sched_in_queue_from(ids[n]) >= 0, $sformatf(
                 "packet %0d (id %0d) unknown to the model", n, ids[n]));

        saved_from.push_back(saved.size());
        saved_count.push_back(states.size());
        foreach (states[i]) saved.push_back(states[i]);

        step(n, states, 1'b1, 1'b0, ok, open_low, open_high);
        judged_lo.push_back(open_low);
        judged_hi.push_back(open_high);
        if (!ok) begin
          int back = n > RELAX_BACK ? n - RELAX_BACK : 0;
          failures++;
          states.delete();
          for (int i = 0; i < saved_count[back]; i++) begin
            sht_shaper_history copy = new();
            copy.launch = saved[saved_from[back]+i].launch;
            copy.base_high = saved[saved_from[back]+i].base_high;
            copy.base_low = saved[saved_from[back]+i].base_low;
            copy.charged_high = saved[saved_from[back]+i].charged_high;
            copy.charged_low = saved[saved_from[back]+i].charged_low;
            copy.first = saved[saved_from[back]+i].first;
            states.push_back(copy);
          end
          for (int m = back; m <= n; m++) step(m, states, 1'b0, 1'b1, ok, open_low, open_high);
        end
        if (trace) begin
          $display("packet %0d: first beat %0d, launch %0d to %0d, %0d histories", n, firsts[n],
                   judged_lo[n], judged_hi[n], states.size());
          foreach (states[i])
            $display("  launch %0d, bucket %0d to %0d bytes in cycle %0d, charged %0d %0d",
                     states[i].launch, bucket_at(states[i], states[i].launch + 2, 1'b1) / 65536,
                     bucket_at(states[i], states[i].launch + 2, 1'b0) / 65536,
                     states[i].launch + 2, states[i].charged_low, states[i].charged_high);
        end
        judged++;
      end
    endfunction

    // first cycle from which every open history has its buckets at zero or
    // above, or at their cap
    function longint settled_from(bit full);
      longint from = 0;
      foreach (states[i]) begin
        sht_shaper_history h = states[i];
        longint v = bucket_at(h, h.launch + 2, 1'b1);
        longint at = full ? h.launch + 2 + (CAP - v + RATE - 1) / RATE : recovered(h, 1'b1);
        from = max2(from, at);
      end
      return from;
    endfunction

    // launches certainly in t + 1 of an aimed commit, by direction
    function void report(output int on_hits, output int off_hits);
      on_hits  = 0;
      off_hits = 0;
      foreach (aim_first[i]) begin
        int n = aim_packet[i];
        bit seen = n < firsts.size();
        longint credit_from = (seen && n > 0 && returns.size() >= BEATS * n) ?
            returns[BEATS*n-1] + SPEC_CREDIT_LAT : -1;
        bit hit = seen && judged_lo[n] == aim_first[i] && judged_hi[n] == aim_first[i];
        if (hit && aim_on[i]) on_hits++;
        if (hit && !aim_on[i]) off_hits++;
        $display("round %0d: SHAPER_EN %0d from cycle %0d, packet %0d credited from %0d (%0d after t + 1), first beat %0d, launch judged in %0d to %0d%s",
                 aim_round[i], aim_on[i], aim_first[i], n, credit_from,
                 credit_from - aim_first[i], seen ? firsts[n] : -1, seen ? judged_lo[n] : -1,
                 seen ? judged_hi[n] : -1, hit ? ", in t + 1" : "");
      end
    endfunction

    virtual task body();
      string level;
      int on_hits;
      int off_hits;
      int shaped_queue = first_queue(ECLASS);
      if ($value$plusargs("LEVEL=%s", level)) class_level = level == "class";
      void'($value$plusargs("ROUNDS=%d", rounds));
      trace = $test$plusargs("TRACE");
      setup_standard(12000);
      env.firmware.set_credit_init(PORT, BEATS);
      set_port(PORT, 1'b1, 1'b0, 0);
      set_port_shaper(PORT, RATE_FIELD, RATE_FIELD, BURST, BURST);
      set_class(ECLASS, 1'b1, 1'b0, 0);
      set_class_shaper(ECLASS, RATE_FIELD, RATE_FIELD, BURST, BURST);
      set_queue_mode(shaped_queue, 1'b1, 0);
      env.egress.mac[PORT].hold();
      commit(1'b0);
      rates_from = env.apb.last_commit_cycle;
      judge_start();
      watching = 1;
      fork
        watch();
      join_none
      feed(shaped_queue, 4, LENGTH, LENGTH);
      start_feeder();
      env.wait_cycles(BURST + 200);
      for (int r = 0; r < rounds && !stalled; r++) round(r);
      watching = 0;
      judge_pending();
      report(on_hits, off_hits);
      $display("%s shaper: %0d packets of port %0d judged, %0d outside the specification; launches certainly in t + 1: %0d of %0d commits enabling the shaper, %0d of %0d disabling it",
               class_level ? "class" : "port", firsts.size(), PORT, failures, on_hits, rounds,
               off_hits, rounds);
      tb_check(on_hits >= (rounds + 3) / 4, $sformatf(
               "only %0d commits enabling the shaper had a launch certainly in t + 1", on_hits));
      tb_check(off_hits >= (rounds + 3) / 4, $sformatf(
               "only %0d commits disabling the shaper had a launch certainly in t + 1", off_hits));
      finish();
    endtask
  endclass

  function automatic sht_test create_sched_test(string name, sht_env env);
    test_dwrr_shares dwrr_shares;
    test_dwrr_shares_class dwrr_shares_class;
    test_dwrr_shares_port dwrr_shares_port;
    test_strict_priority strict_priority;
    test_strict_priority_port strict_priority_port;
    test_pause_gating pause_gating;
    test_shaper_rates shaper_rates;
    test_shaper_commit shaper_commit;
    test_sched_mode_commit sched_mode_commit;
    test_sched_mode_flip sched_mode_flip;
    test_sched_small_quantum sched_small_quantum;
    test_sched_1024_queues sched_1024_queues;
    test_sched_reset sched_reset;
    test_sched_range_commit sched_range_commit;
    test_shaper_enable_commit shaper_enable_commit;
    case (name)
      "dwrr_shares": begin
        dwrr_shares = new(name, env);
        return dwrr_shares;
      end
      "dwrr_shares_class": begin
        dwrr_shares_class = new(name, env);
        return dwrr_shares_class;
      end
      "dwrr_shares_port": begin
        dwrr_shares_port = new(name, env);
        return dwrr_shares_port;
      end
      "strict_priority": begin
        strict_priority = new(name, env);
        return strict_priority;
      end
      "strict_priority_port": begin
        strict_priority_port = new(name, env);
        return strict_priority_port;
      end
      "pause_gating": begin
        pause_gating = new(name, env);
        return pause_gating;
      end
      "shaper_rates": begin
        shaper_rates = new(name, env);
        return shaper_rates;
      end
      "shaper_commit": begin
        shaper_commit = new(name, env);
        return shaper_commit;
      end
      "sched_mode_commit": begin
        sched_mode_commit = new(name, env);
        return sched_mode_commit;
      end
      "sched_mode_flip": begin
        sched_mode_flip = new(name, env);
        return sched_mode_flip;
      end
      "sched_small_quantum": begin
        sched_small_quantum = new(name, env);
        return sched_small_quantum;
      end
      "sched_1024_queues": begin
        sched_1024_queues = new(name, env);
        return sched_1024_queues;
      end
      "sched_range_commit": begin
        sched_range_commit = new(name, env);
        return sched_range_commit;
      end
      "sched_reset": begin
        sched_reset = new(name, env);
        return sched_reset;
      end
      "shaper_enable_commit": begin
        shaper_enable_commit = new(name, env);
        return shaper_enable_commit;
      end
      default: return null;
    endcase
  endfunction

endpackage
