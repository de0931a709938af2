package tb_qm_pkg;

  import sht_pkg::*;

  // latencies the specification gives, counted from the input cycle
  localparam int unsigned LAUNCH_LAT = 4;
  localparam int unsigned ENQ_EVT_LAT = 2;
  localparam int unsigned DEQ_EVT_LAT = QM_EVT_LAT;
  localparam int unsigned MIG_EVT_LAT = 2;
  localparam int unsigned STAT_LAT = 3;
  localparam int unsigned INIT_CYCLES = NUM_QUEUES;
  localparam int unsigned FREE_LAT = 3;
  localparam int unsigned FREE_SETTLE = 5;

  // enqueue-side operation carried out in a cycle
  typedef enum {
    ENQ_NONE,
    ENQ_INGRESS,
    ENQ_REFILL,
    ENQ_CMD
  } enq_kind_e;

  // what the launch, spill answer and release outputs show in one cycle
  typedef struct {
    longint   cycle;
    bit       launch_valid;
    launch_t  launch;
    bit       sp_valid;
    sp_resp_t sp;
    bit       rel_valid;
    adm_rel_t rel;
  } exp_out_t;

  // the answer to a spill pop, two cycles after acceptance
  typedef struct {
    longint  cycle;
    sp_ack_t ack;
  } exp_ack_t;

  typedef struct {
    longint  cycle;
    qm_evt_t evt;
  } exp_evt_t;

  typedef struct {
    longint   cycle;
    mig_evt_t evt;
  } exp_mev_t;

  typedef struct {
    longint cycle;
    logic [CELL_CNT_W-1:0] pkts;
    mig_state_e state;
  } exp_stat_t;

  // a queue's packets and state before the operations of one cycle
  typedef struct {
    qid_t qid;
    int unsigned pkts;
    mig_state_e state;
  } snapshot_t;

  typedef struct {
    longint cycle;
    string  kind;
  } op_note_t;

  class qm_model;

    desc_t h_list[NUM_QUEUES][$];
    desc_t t_list[NUM_QUEUES][$];
    mig_state_e mig[NUM_QUEUES];
    longint last_launch[NUM_QUEUES];
    longint last_enq[NUM_QUEUES];

    // last operations of each side per queue, for the meet coverage
    longint last_deq_cycle[NUM_QUEUES];
    string last_deq_kind[NUM_QUEUES];
    op_note_t enq_hist[NUM_QUEUES][$];
    op_note_t deq_hist[NUM_QUEUES][$];
    int unsigned meets[string];
    int unsigned kinds[string];

    // hazard cases seen
    longint hit_same_cycle;
    longint hit_same_cycle_last;
    longint hit_enq_before[3];
    longint hit_launch_before[3];
    longint hit_gap_exact;
    longint hit_empty_enq;

    exp_out_t exp_out[$];
    exp_ack_t exp_ack[$];
    exp_evt_t exp_enq[$];
    exp_evt_t exp_deq[$];
    exp_evt_t exp_hcnt[$];
    exp_mev_t exp_mev[$];
    exp_stat_t exp_stat[$];
    snapshot_t prior[$];
    longint free_cycles[$];
    longint held;
    int unsigned errors;
    longint checked_launches;
    longint checked_answers;
    longint checked_acks;
    longint checked_events;
    longint checked_mig_events;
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
      checked_answers = 0;
      checked_acks = 0;
      checked_events = 0;
      checked_mig_events = 0;
      checked_stats = 0;
      reset();
    endfunction

    function void reset();
      foreach (h_list[q]) begin
        h_list[q].delete();
        t_list[q].delete();
        mig[q] = MIG_NORMAL;
        last_launch[q] = -1000;
        last_enq[q] = -1000;
        last_deq_cycle[q] = -1000;
        enq_hist[q].delete();
        deq_hist[q].delete();
        last_deq_kind[q] = "";
      end
      exp_out.delete();
      exp_ack.delete();
      exp_enq.delete();
      exp_deq.delete();
      exp_hcnt.delete();
      exp_mev.delete();
      exp_stat.delete();
      prior.delete();
      free_cycles.delete();
      held = 0;
    endfunction

    function int unsigned count(qid_t q);
      return h_list[q].size() + t_list[q].size();
    endfunction

    function bit can_launch(qid_t q, longint cycle);
      return (h_list[q].size() != 0) && (cycle - last_launch[q] >= longint'(RELAUNCH_GAP));
    endfunction

    function void error(longint cycle, string what);
      errors++;
      $error("cycle %0d: %s", cycle, what);
    endfunction

    function int unsigned h_cells(qid_t q);
      int unsigned sum = 0;
      for (int i = 0; i < h_list[q].size(); i++) sum += h_list[q][i].cells;
      return sum;
    endfunction

    function void note(qid_t q);
      snapshot_t s;
      foreach (prior[i]) begin
        if (prior[i].qid == q) return;
      end
      s.qid   = q;
      s.pkts  = count(q);
      s.state = mig[q];
      prior.push_back(s);
    endfunction

    // same-queue meets: the deq and enq kinds and the enq cycle minus the deq cycle
    function void meet_deq(longint cycle, qid_t q, string kind);
      if ((kind == "launch") && (last_deq_kind[q] == "pop") && (cycle - last_deq_cycle[q] <= 2)) begin
        meets[$sformatf("pop_then_launch/%0d", cycle-last_deq_cycle[q])]++;
      end
      if ((kind == "pop") && (last_deq_kind[q] == "launch") && (cycle - last_deq_cycle[q] <= 2)) begin
        meets[$sformatf("launch_then_pop/%0d", cycle-last_deq_cycle[q])]++;
      end
      for (int i = 0; i < enq_hist[q].size(); i++) begin
        if (enq_hist[q][i].cycle >= cycle - 2) begin
          meets[$sformatf("%s/%s/%0d", kind, enq_hist[q][i].kind, enq_hist[q][i].cycle-cycle)]++;
        end
      end
      last_deq_cycle[q] = cycle;
      last_deq_kind[q]  = kind;
      deq_hist[q].push_back('{cycle, kind});
      while (deq_hist[q][0].cycle < cycle - 2) void'(deq_hist[q].pop_front());
    endfunction

    function void meet_enq(longint cycle, qid_t q, string kind);
      for (int i = 0; i < deq_hist[q].size(); i++) begin
        if (deq_hist[q][i].cycle >= cycle - 2) begin
          meets[$sformatf("%s/%s/%0d", deq_hist[q][i].kind, kind, cycle-deq_hist[q][i].cycle)]++;
        end
      end
      enq_hist[q].push_back('{cycle, kind});
      while (enq_hist[q][0].cycle < cycle - 2) void'(enq_hist[q].pop_front());
    endfunction

    function void expect_mev(longint cycle, mig_evt_e kind, qid_t q, pkt_cells_t cells,
                             logic lossless);
      exp_mev_t m;
      m.cycle = cycle + longint'(MIG_EVT_LAT);
      m.evt.kind = kind;
      m.evt.qid = q;
      m.evt.cells = cells;
      m.evt.lossless = lossless;
      exp_mev.push_back(m);
      kinds[kind.name()]++;
    endfunction

    // one cycle of carried-out operations: the dequeue side goes first
    function void apply(longint cycle, bit launch_valid, qid_t launch_qid, port_t launch_port,
                        bit sp_valid, sp_req_t sp, bit sp_stop,
                        logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] modes, enq_kind_e enq_kind,
                        qm_enq_t enq, bit room, mig_cmd_t cmd);
      bit same;
      bit h_was_empty;
      bit h_grows;
      qid_t q;
      desc_t popped;
      exp_out_t eo;
      exp_evt_t ev;
      string enq_name;

      prior.delete();
      q = (enq_kind == ENQ_CMD) ? cmd.qid : enq.qid;
      same = launch_valid && (enq_kind != ENQ_NONE) && (launch_qid == q);

      if (launch_valid) begin
        if (!can_launch(launch_qid, cycle)) begin
          error(cycle, $sformatf("stimulus launched queue %0d illegally", launch_qid));
          return;
        end
        note(launch_qid);
        if (same) begin
          hit_same_cycle++;
          if (h_list[launch_qid].size() == 1) hit_same_cycle_last++;
        end
        for (int d = 1; d <= 2; d++) begin
          if (cycle - last_enq[launch_qid] == longint'(d)) hit_enq_before[d]++;
        end
        if (cycle - last_launch[launch_qid] == longint'(RELAUNCH_GAP)) hit_gap_exact++;
        meet_deq(cycle, launch_qid, "launch");
        popped = h_list[launch_qid].pop_front();
        last_launch[launch_qid] = cycle;
        eo = '{default: '0};
        eo.cycle = cycle + longint'(LAUNCH_LAT);
        eo.launch_valid = 1'b1;
        eo.launch.qid = launch_qid;
        eo.launch.port = launch_port;
        eo.launch.desc = popped;
        eo.rel_valid = 1'b1;
        eo.rel.qid = launch_qid;
        eo.rel.iclass = popped.iclass;
        eo.rel.pool = popped.pool;
        eo.rel.charge = popped.charge;
        eo.rel.cells = popped.cells;
        eo.rel.lossless = popped.lossless;
        eo.rel.class_release = (popped.charge != CHG_REFILL);
        eo.rel.desc = 1'b1;
        eo.rel.spill = 1'b0;
        exp_out.push_back(eo);
        free_cycles.push_back(cycle);
        held--;
      end

      // a pop takes a lossy head that fits its room, with the modes of its state stage
      if (sp_valid) begin
        exp_ack_t ea;
        note(sp.qid);
        if (t_list[sp.qid].size() <= 1) meets["pop_small_t"]++;
        meet_deq(cycle, sp.qid, "pop");
        ea.cycle = cycle + 2;
        ea.ack = '0;
        ea.ack.qid = sp.qid;
        if (t_list[sp.qid].size() != 0) begin
          desc_t hd;
          port_t hp;
          hd = t_list[sp.qid][0];
          hp = hd.iclass[ICLASS_W-1-:PORT_W];
          ea.ack.cells = hd.cells;
          ea.ack.lossless = hd.lossless
              || ((hp < PORT_W'(NUM_PORTS)) && modes[hp][hd.iclass[PRIO_W-1:0]]);
        end
        ea.ack.stopped = sp_stop;
        if (t_list[sp.qid].size() == 0) begin
          ea.ack.empty = 1'b1;
          kinds["sp_empty"]++;
        end else if (sp_stop) begin
          kinds["sp_stopped"]++;
        end else if (ea.ack.lossless) begin
          kinds["sp_lossless"]++;
        end else if (ea.ack.cells > sp.room) begin
          kinds["sp_room"]++;
        end else begin
          ea.ack.taken = 1'b1;
          popped = t_list[sp.qid].pop_front();
          eo = '{default: '0};
          eo.cycle = cycle + longint'(LAUNCH_LAT);
          eo.sp_valid = 1'b1;
          eo.sp.qid = sp.qid;
          eo.sp.desc = popped;
          eo.rel_valid = 1'b1;
          eo.rel.qid = sp.qid;
          eo.rel.iclass = popped.iclass;
          eo.rel.pool = popped.pool;
          eo.rel.charge = popped.charge;
          eo.rel.cells = popped.cells;
          eo.rel.lossless = popped.lossless;
          eo.rel.class_release = 1'b1;
          eo.rel.desc = 1'b1;
          eo.rel.spill = 1'b1;
          free_cycles.push_back(cycle);
          held--;
          kinds["pop"]++;
          exp_out.push_back(eo);
        end
        exp_ack.push_back(ea);
      end

      if (enq_kind != ENQ_NONE) begin
        note(q);
        h_was_empty = (h_list[q].size() == 0);
        h_grows = 1'b0;
        enq_name = "";
        case (enq_kind)
          ENQ_INGRESS: begin
            bit spill_ok;
            for (int d = 1; d <= 2; d++) begin
              if (cycle - last_launch[q] == longint'(d)) hit_launch_before[d]++;
            end
            if (count(q) == 0) hit_empty_enq++;
            last_enq[q] = cycle;
            spill_ok = enq.spill && room && !enq.desc.lossless;
            held++;
            case (mig[q])
              MIG_NORMAL: begin
                if (spill_ok) begin
                  mig[q] = MIG_SPILLING;
                  t_list[q].push_back(enq.desc);
                  expect_mev(cycle, MEV_START, q, enq.desc.cells, enq.desc.lossless);
                  enq_name = "ingress_t";
                end else begin
                  h_list[q].push_back(enq.desc);
                  h_grows  = 1'b1;
                  enq_name = "ingress_h";
                end
              end
              MIG_SPILLING: begin
                t_list[q].push_back(enq.desc);
                expect_mev(cycle, MEV_T_APPEND, q, enq.desc.cells, enq.desc.lossless);
                enq_name = "ingress_t";
              end
              default: begin
                t_list[q].push_back(enq.desc);
                if (spill_ok) begin
                  mig[q] = MIG_SPILLING;
                  expect_mev(cycle, MEV_RESPILL, q, enq.desc.cells, enq.desc.lossless);
                end else begin
                  expect_mev(cycle, MEV_T_APPEND, q, enq.desc.cells, enq.desc.lossless);
                end
                enq_name = "ingress_t";
              end
            endcase
          end
          ENQ_REFILL: begin
            last_enq[q] = cycle;
            h_list[q].push_back(enq.desc);
            h_grows = 1'b1;
            held++;
            enq_name = "refill";
            kinds["refill"]++;
          end
          default: begin
            bit do_splice;
            do_splice = 1'b0;
            case (cmd.kind)
              MCMD_CLOSE: begin
                if (mig[q] == MIG_SPILLING) mig[q] = MIG_CLOSING;
                expect_mev(cycle, MEV_CLOSED, q, '0, 1'b0);
                enq_name = "close";
              end
              MCMD_SPLICE: begin
                if (mig[q] == MIG_NORMAL) begin
                  error(cycle, $sformatf("stimulus spliced NORMAL queue %0d", q));
                end
                if (mig[q] == MIG_CLOSING) begin
                  do_splice = 1'b1;
                  expect_mev(cycle, MEV_SPLICED, q, '0, 1'b0);
                end else begin
                  expect_mev(cycle, MEV_SPLICE_REFUSED, q, '0, 1'b0);
                end
                enq_name = do_splice ? "splice" : "refused";
              end
              default: begin
                do_splice = (mig[q] != MIG_NORMAL);
                expect_mev(cycle, MEV_SPLICED, q, '0, 1'b0);
                enq_name = "abandon";
              end
            endcase
            if (do_splice) begin
              if (sp_valid && (sp.qid == q)) begin
                error(cycle, $sformatf("splice and spill pop of queue %0d in one cycle", q));
              end
              if (h_was_empty && (t_list[q].size() != 0)) enq_name = {enq_name, "_empty_h"};
              while (t_list[q].size() != 0) h_list[q].push_back(t_list[q].pop_front());
              mig[q]  = MIG_NORMAL;
              h_grows = 1'b1;
            end
          end
        endcase
        meet_enq(cycle, q, enq_name);

        // an enqueue event when H gains a head, unless a launch of the queue reports it
        if (h_grows && h_was_empty && (h_list[q].size() != 0) && !same) begin
          ev.cycle = cycle + longint'(ENQ_EVT_LAT);
          ev.evt.qid = q;
          ev.evt.backlog = 1'b1;
          ev.evt.head_bytes = h_list[q][0].bytes;
          ev.evt.h_cells = cell_cnt_t'(h_cells(q));
          exp_enq.push_back(ev);
        end

        // cells of H for refill after every enqueue-side change of H
        if (h_grows && !same) begin
          ev.cycle = cycle + longint'(ENQ_EVT_LAT);
          ev.evt = '0;
          ev.evt.qid = q;
          ev.evt.h_cells = cell_cnt_t'(h_cells(q));
          exp_hcnt.push_back(ev);
        end
      end

      if (launch_valid) begin
        ev.cycle = cycle + longint'(DEQ_EVT_LAT);
        ev.evt.qid = launch_qid;
        ev.evt.backlog = (h_list[launch_qid].size() != 0);
        ev.evt.head_bytes = ev.evt.backlog ? h_list[launch_qid][0].bytes : '0;
        ev.evt.h_cells = cell_cnt_t'(h_cells(launch_qid));
        exp_deq.push_back(ev);
      end
    endfunction

    // a status read sees the operations up to two cycles before it; called
    // before the operations of its own cycle are applied
    function void expect_stat(longint cycle, qid_t q);
      exp_stat_t es;
      es.cycle = cycle + longint'(STAT_LAT);
      es.pkts  = (CELL_CNT_W)'(count(q));
      es.state = mig[q];
      foreach (prior[i]) begin
        if (prior[i].qid == q) begin
          es.pkts  = (CELL_CNT_W)'(prior[i].pkts);
          es.state = prior[i].state;
        end
      end
      exp_stat.push_back(es);
    endfunction

    // free descriptors once every release older than lat cycles has returned its own
    function longint free_after(longint cycle, int unsigned lat);
      longint pending = 0;
      foreach (free_cycles[i]) begin
        if (free_cycles[i] + longint'(lat) > cycle) pending++;
      end
      return longint'(NUM_DESC) - held - pending;
    endfunction

    function void retire_free_cycles(longint cycle);
      while (free_cycles.size() != 0) begin
        if (free_cycles[0] + longint'(FREE_SETTLE) >= cycle) break;
        void'(free_cycles.pop_front());
      end
    endfunction

    function void check_ack(longint cycle, bit valid, sp_ack_t ack);
      if ((exp_ack.size() != 0) && (exp_ack[0].cycle < cycle)) begin
        error(cycle, $sformatf("pop answer due in cycle %0d missing", exp_ack[0].cycle));
        void'(exp_ack.pop_front());
      end
      if (!valid) return;
      if ((exp_ack.size() == 0) || (exp_ack[0].cycle != cycle)) begin
        error(cycle, $sformatf("unexpected pop answer of queue %0d", ack.qid));
        return;
      end
      if (ack !== exp_ack[0].ack) begin
        error(cycle, $sformatf("pop answer: expected %p, seen %p", exp_ack[0].ack, ack));
      end
      checked_acks++;
      void'(exp_ack.pop_front());
    endfunction

    function void check_out(longint cycle, bit launch_valid, launch_t launch, bit sp_valid,
                            sp_resp_t sp, bit rel_valid, adm_rel_t rel);
      if ((exp_out.size() != 0) && (exp_out[0].cycle < cycle)) begin
        error(cycle, $sformatf("answer due in cycle %0d missing", exp_out[0].cycle));
        void'(exp_out.pop_front());
      end
      if (!launch_valid && !sp_valid && !rel_valid) return;
      if ((exp_out.size() == 0) || (exp_out[0].cycle != cycle)) begin
        error(cycle, $sformatf(
              "unexpected output: launch %b q%0d, spill answer %b q%0d, release %b",
              launch_valid,
              launch.qid,
              sp_valid,
              sp.qid,
              rel_valid
              ));
        return;
      end
      if ((launch_valid !== exp_out[0].launch_valid) || (sp_valid !== exp_out[0].sp_valid) ||
          (rel_valid !== exp_out[0].rel_valid)) begin
        error(cycle, $sformatf(
              "valids: expected launch %b answer %b release %b, seen %b %b %b",
              exp_out[0].launch_valid,
              exp_out[0].sp_valid,
              exp_out[0].rel_valid,
              launch_valid,
              sp_valid,
              rel_valid
              ));
      end
      if (launch_valid && (launch !== exp_out[0].launch)) begin
        error(cycle, $sformatf(
              "launch of queue %0d: expected %p, seen %p",
              exp_out[0].launch.qid,
              exp_out[0].launch,
              launch
              ));
      end
      if (sp_valid && (sp !== exp_out[0].sp)) begin
        error(
            cycle, $sformatf(
            "spill answer of queue %0d: expected %p, seen %p", exp_out[0].sp.qid, exp_out[0].sp, sp
            ));
      end
      if (rel_valid && (rel !== exp_out[0].rel)) begin
        error(cycle, $sformatf(
              "release of queue %0d: expected %p, seen %p", exp_out[0].rel.qid, exp_out[0].rel, rel
              ));
      end
      if (launch_valid) checked_launches++;
      if (sp_valid) checked_answers++;
      void'(exp_out.pop_front());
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

    function void check_mev(longint cycle, bit valid, mig_evt_t evt);
      if ((exp_mev.size() != 0) && (exp_mev[0].cycle < cycle)) begin
        error(cycle, $sformatf(
              "migration event %p due in cycle %0d missing", exp_mev[0].evt, exp_mev[0].cycle));
        void'(exp_mev.pop_front());
      end
      if (!valid) return;
      if ((exp_mev.size() == 0) || (exp_mev[0].cycle != cycle)) begin
        error(cycle, $sformatf("unexpected migration event %p", evt));
        return;
      end
      if (evt !== exp_mev[0].evt) begin
        error(cycle, $sformatf("migration event: expected %p, seen %p", exp_mev[0].evt, evt));
      end
      checked_mig_events++;
      void'(exp_mev.pop_front());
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
      if ((pkts !== exp_stat[0].pkts) || (state !== exp_stat[0].state)) begin
        error(cycle, $sformatf(
              "status read: expected %0d packets %s, seen %0d %s",
              exp_stat[0].pkts,
              exp_stat[0].state.name(),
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
      foreach (kinds[k]) $display("operations: %s %0d", k, kinds[k]);
      foreach (meets[k]) $display("meets: %s %0d", k, meets[k]);
    endfunction

    // every hazard case must have occurred at least once
    function bit all_hit();
      return (hit_same_cycle_last != 0) && (hit_enq_before[1] != 0) && (hit_enq_before[2] != 0) &&
          (hit_launch_before[1] != 0) && (hit_launch_before[2] != 0) && (hit_gap_exact != 0) &&
          (hit_empty_enq != 0);
    endfunction

    function bit all_kinds_hit();
      string need[$];
      bit ok = 1'b1;
      need = '{
          "MEV_T_APPEND",
          "MEV_START",
          "MEV_RESPILL",
          "MEV_CLOSED",
          "MEV_SPLICED",
          "MEV_SPLICE_REFUSED",
          "sp_empty",
          "sp_stopped",
          "sp_lossless",
          "sp_room",
          "pop",
          "refill"
      };
      foreach (need[i]) begin
        if (!kinds.exists(need[i])) begin
          $display("operation never driven: %s", need[i]);
          ok = 1'b0;
        end
      end
      return ok;
    endfunction

    // the meets of one queue the pipeline must bypass, in equal and consecutive cycles
    function bit all_meets_hit();
      string need[$];
      bit ok = 1'b1;
      need = '{
          "pop_small_t",
          "pop_then_launch/1",
          "pop_then_launch/2",
          "launch_then_pop/1",
          "launch_then_pop/2"
      };
      for (int d = -2; d <= 2; d++) begin
        need.push_back($sformatf("launch/refill/%0d", d));
        need.push_back($sformatf("launch/ingress_h/%0d", d));
        need.push_back($sformatf("pop/ingress_t/%0d", d));
        need.push_back($sformatf("launch/splice/%0d", d));
        need.push_back($sformatf("launch/splice_empty_h/%0d", d));
        need.push_back($sformatf("launch/abandon_empty_h/%0d", d));
        // a pop and a splice issued together are excluded, and a command is
        // carried out the cycle after it is taken
        if ((d < 0) || (d == 2)) begin
          need.push_back($sformatf("pop/splice/%0d", d));
          need.push_back($sformatf("pop/abandon_empty_h/%0d", d));
        end
      end
      foreach (need[i]) begin
        if (!meets.exists(need[i])) begin
          $display("meet never driven: %s", need[i]);
          ok = 1'b0;
        end
      end
      return ok;
    endfunction

    function bit idle();
      return (exp_out.size() == 0) && (exp_ack.size() == 0) && (exp_enq.size() == 0) &&
          (exp_deq.size() == 0) &&
          (exp_hcnt.size() == 0) &&
          (exp_mev.size() == 0) && (exp_stat.size() == 0);
    endfunction

  endclass

endpackage
