package tb_qm_pkg;

  import sht_pkg::*;

  // latencies the specification gives, counted from the input cycle
  localparam int unsigned LAUNCH_LAT = 4;
  localparam int unsigned ENQ_EVT_LAT = 2;
  localparam int unsigned DEQ_EVT_LAT = QM_EVT_LAT;
  localparam int unsigned STAT_LAT = 3;
  localparam int unsigned INIT_CYCLES = NUM_QUEUES;
  localparam int unsigned FREE_LAT = 3;
  localparam int unsigned FREE_SETTLE = 5;

  typedef struct {
    longint   cycle;
    launch_t  launch;
    adm_rel_t rel;
  } exp_launch_t;

  typedef struct {
    longint  cycle;
    qm_evt_t evt;
  } exp_evt_t;

  typedef struct {
    longint cycle;
    logic [CELL_CNT_W-1:0] pkts;
  } exp_stat_t;

  class qm_model;

    desc_t queue[NUM_QUEUES][$];
    longint last_launch[NUM_QUEUES];
    longint last_enq[NUM_QUEUES];

    // hazard cases seen
    longint hit_same_cycle;
    longint hit_same_cycle_last;
    longint hit_enq_before[3];
    longint hit_launch_before[3];
    longint hit_gap_exact;
    longint hit_empty_enq;
    exp_launch_t exp_launch[$];
    exp_evt_t exp_enq[$];
    exp_evt_t exp_deq[$];
    exp_stat_t exp_stat[$];
    longint launch_cycles[$];
    longint held;
    int unsigned errors;
    longint checked_launches;
    longint checked_events;
    longint checked_stats;

    function new();
      errors = 0;
      hit_same_cycle = 0;
      hit_same_cycle_last = 0;
      hit_enq_before = '{default: 0};
      hit_launch_before = '{default: 0};
      hit_gap_exact = 0;
      hit_empty_enq = 0;
      checked_launches = 0;
      checked_events = 0;
      checked_stats = 0;
      reset();
    endfunction

    function void reset();
      foreach (queue[q]) begin
        queue[q].delete();
        last_launch[q] = -1000;
        last_enq[q] = -1000;
      end
      exp_launch.delete();
      exp_enq.delete();
      exp_deq.delete();
      exp_stat.delete();
      launch_cycles.delete();
      held = 0;
    endfunction

    function int unsigned count(qid_t q);
      return queue[q].size();
    endfunction

    function bit can_launch(qid_t q, longint cycle);
      return (queue[q].size() != 0) && (cycle - last_launch[q] >= longint'(RELAUNCH_GAP));
    endfunction

    function void error(longint cycle, string what);
      errors++;
      $error("cycle %0d: %s", cycle, what);
    endfunction

    // one cycle of accepted operations: the launch goes ahead of the enqueue
    function void apply(longint cycle, bit launch_valid, qid_t launch_qid, port_t launch_port,
                        bit enq_valid, qm_enq_t enq);
      bit same;
      desc_t popped;
      exp_launch_t el;
      exp_evt_t ev;
      same = launch_valid && enq_valid && (launch_qid == enq.qid);

      if (launch_valid) begin
        if (!can_launch(launch_qid, cycle)) begin
          error(cycle, $sformatf("stimulus launched queue %0d illegally", launch_qid));
          return;
        end
        if (same) begin
          hit_same_cycle++;
          if (queue[launch_qid].size() == 1) hit_same_cycle_last++;
        end
        for (int d = 1; d <= 2; d++) begin
          if (cycle - last_enq[launch_qid] == longint'(d)) hit_enq_before[d]++;
        end
        if (cycle - last_launch[launch_qid] == longint'(RELAUNCH_GAP)) hit_gap_exact++;
        popped = queue[launch_qid].pop_front();
        last_launch[launch_qid] = cycle;
        el.cycle = cycle + longint'(LAUNCH_LAT);
        el.launch.qid = launch_qid;
        el.launch.port = launch_port;
        el.launch.desc = popped;
        el.rel.qid = launch_qid;
        el.rel.iclass = popped.iclass;
        el.rel.pool = popped.pool;
        el.rel.charge = popped.charge;
        el.rel.cells = popped.cells;
        el.rel.lossless = popped.lossless;
        el.rel.class_release = 1'b1;
        el.rel.desc = 1'b1;
        exp_launch.push_back(el);
        launch_cycles.push_back(cycle);
        held--;
      end

      if (enq_valid) begin
        for (int d = 1; d <= 2; d++) begin
          if (cycle - last_launch[enq.qid] == longint'(d)) hit_launch_before[d]++;
        end
        if (queue[enq.qid].size() == 0) hit_empty_enq++;
        last_enq[enq.qid] = cycle;
        if ((queue[enq.qid].size() == 0) && !same) begin
          ev.cycle = cycle + longint'(ENQ_EVT_LAT);
          ev.evt.qid = enq.qid;
          ev.evt.backlog = 1'b1;
          ev.evt.head_bytes = enq.desc.bytes;
          exp_enq.push_back(ev);
        end
        queue[enq.qid].push_back(enq.desc);
        held++;
      end

      if (launch_valid) begin
        ev.cycle = cycle + longint'(DEQ_EVT_LAT);
        ev.evt.qid = launch_qid;
        ev.evt.backlog = (queue[launch_qid].size() != 0);
        ev.evt.head_bytes = ev.evt.backlog ? queue[launch_qid][0].bytes : '0;
        exp_deq.push_back(ev);
      end
    endfunction

    function void expect_stat(longint cycle, logic [CELL_CNT_W-1:0] pkts);
      exp_stat_t es;
      es.cycle = cycle + longint'(STAT_LAT);
      es.pkts  = pkts;
      exp_stat.push_back(es);
    endfunction

    // free descriptors once every launch older than lat cycles has returned its own
    function longint free_after(longint cycle, int unsigned lat);
      longint pending = 0;
      foreach (launch_cycles[i]) begin
        if (launch_cycles[i] + longint'(lat) > cycle) pending++;
      end
      return longint'(NUM_DESC) - held - pending;
    endfunction

    function void retire_launch_cycles(longint cycle);
      while (launch_cycles.size() != 0) begin
        if (launch_cycles[0] + longint'(FREE_SETTLE) >= cycle) break;
        void'(launch_cycles.pop_front());
      end
    endfunction

    function void check_launch(longint cycle, bit valid, launch_t launch, bit rel_valid,
                               adm_rel_t rel);
      if (valid != rel_valid) begin
        error(cycle, "o_launch_valid and o_rel_valid differ");
      end
      if ((exp_launch.size() != 0) && (exp_launch[0].cycle < cycle)) begin
        error(cycle, $sformatf(
              "launch of queue %0d due in cycle %0d missing",
              exp_launch[0].launch.qid,
              exp_launch[0].cycle
              ));
        void'(exp_launch.pop_front());
      end
      if (!valid) return;
      if ((exp_launch.size() == 0) || (exp_launch[0].cycle != cycle)) begin
        error(cycle, $sformatf("unexpected launch of queue %0d", launch.qid));
        return;
      end
      if (launch !== exp_launch[0].launch) begin
        error(cycle, $sformatf(
              "launch of queue %0d: expected %p, seen %p",
              exp_launch[0].launch.qid,
              exp_launch[0].launch,
              launch
              ));
      end
      if (rel !== exp_launch[0].rel) begin
        error(cycle, $sformatf(
              "release of queue %0d: expected %p, seen %p",
              exp_launch[0].launch.qid,
              exp_launch[0].rel,
              rel
              ));
      end
      checked_launches++;
      void'(exp_launch.pop_front());
    endfunction

    function void check_evt(longint cycle, string side, bit valid, qm_evt_t evt,
                            ref exp_evt_t exp_q[$]);
      if ((exp_q.size() != 0) && (exp_q[0].cycle < cycle)) begin
        error(
            cycle, $sformatf(
            "%s event of queue %0d due in cycle %0d missing", side, exp_q[0].evt.qid, exp_q[0].cycle
            ));
        void'(exp_q.pop_front());
      end
      if (!valid) return;
      if ((exp_q.size() == 0) || (exp_q[0].cycle != cycle)) begin
        error(cycle, $sformatf("unexpected %s event %p", side, evt));
        return;
      end
      if (evt !== exp_q[0].evt) begin
        error(cycle, $sformatf("%s event: expected %p, seen %p", side, exp_q[0].evt, evt));
      end
      checked_events++;
      void'(exp_q.pop_front());
    endfunction

    function void check_stat(longint cycle, bit valid, logic [CELL_CNT_W-1:0] pkts,
                             mig_state_e state);
      if ((exp_stat.size() != 0) && (exp_stat[0].cycle < cycle)) begin
        error(cycle, "status read answer missing");
        void'(exp_stat.pop_front());
      end
      if (!valid) return;
      if ((exp_stat.size() == 0) || (exp_stat[0].cycle != cycle)) begin
        error(cycle, "unexpected status read answer");
        return;
      end
      if ((pkts !== exp_stat[0].pkts) || (state !== MIG_NORMAL)) begin
        error(cycle, $sformatf(
              "status read: expected %0d packets NORMAL, seen %0d %s",
              exp_stat[0].pkts,
              pkts,
              state.name()
              ));
      end
      checked_stats++;
      void'(exp_stat.pop_front());
    endfunction

    function void report_hits();
      $display("hazards: same cycle %0d, of them on the last packet %0d", hit_same_cycle,
               hit_same_cycle_last);
      $display("hazards: enqueue 1 and 2 cycles before a launch %0d %0d", hit_enq_before[1],
               hit_enq_before[2]);
      $display("hazards: launch 1 and 2 cycles before an enqueue %0d %0d", hit_launch_before[1],
               hit_launch_before[2]);
      $display("hazards: relaunch at the gap %0d, enqueue to an empty queue %0d", hit_gap_exact,
               hit_empty_enq);
    endfunction

    // every hazard case must have occurred at least once
    function bit all_hit();
      return (hit_same_cycle_last != 0) && (hit_enq_before[1] != 0) && (hit_enq_before[2] != 0) &&
          (hit_launch_before[1] != 0) && (hit_launch_before[2] != 0) && (hit_gap_exact != 0) &&
          (hit_empty_enq != 0);
    endfunction

    function bit idle();
      return (exp_launch.size() == 0) && (exp_enq.size() == 0) && (exp_deq.size() == 0) &&
          (exp_stat.size() == 0);
    endfunction

  endclass

endpackage
