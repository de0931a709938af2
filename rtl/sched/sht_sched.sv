module sht_sched
  import sht_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  eclass_cfg_t                  i_eclass_cfg   [NUM_ECLASS],
    input  port_cfg_t                    i_port_cfg     [ NUM_PORTS],
    input  logic                         i_commit,
    input  logic                         i_evt_enq_valid,
    input  qm_evt_t                      i_evt_enq,
    input  logic                         i_evt_deq_valid,
    input  qm_evt_t                      i_evt_deq,
    output logic                         o_launch_valid,
    output qid_t                         o_launch_qid,
    output port_t                        o_launch_port,
    input  logic        [ NUM_PORTS-1:0] i_deq_ready,
    input  logic        [ NUM_PORTS-1:0] i_credit_return,
    input  logic        [NUM_ECLASS-1:0] i_pause
);

  localparam int unsigned CREDIT_S_W = CREDIT_W + 2;
  localparam int unsigned HISTORY = RELAUNCH_GAP - 1;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned PORT_SLOTS = 2;
  localparam int unsigned LOW_W = QID_W / 2;
  localparam int unsigned LOW_SIZE = 1 << LOW_W;
  localparam int unsigned HIGH_SIZE = NUM_QUEUES / LOW_SIZE;

  typedef logic signed [CREDIT_S_W-1:0] credit_t;
  typedef logic [NUM_PORTS-1:0] port_set_t;
  typedef logic [SLOT_W-1:0] slot_cnt_t;

  // pause gating and class fields join with the class level
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_ECLASS-1:0] pause_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign pause_unused = i_pause;

  // round robin: first request above the last grant, else the lowest request
  function automatic port_set_t rr_grant(port_set_t request, port_set_t above_last);
    port_set_t masked;
    port_set_t pick;
    port_set_t grant;
    masked = request & above_last;
    pick   = (|masked) ? masked : request;
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant[p] = pick[p] && (pick & port_set_t'((1 << p) - 1)) == '0;
    end
    return grant;
  endfunction

  function automatic port_set_t rr_above(port_set_t grant);
    port_set_t above;
    above[0] = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      above[p] = above[p-1] | grant[p-1];
    end
    return above;
  endfunction

  function automatic port_t port_of(port_set_t grant);
    port_t index;
    index = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grant[p]) begin
        index = index | port_t'(p);
      end
    end
    return index;
  endfunction

  // queue to port map
  logic [NUM_QUEUES-1:0] map_valid;
  port_t map_port[NUM_QUEUES];
  logic map_sweeping;
  logic commit_d1_r;
  logic commit_d2_r;

  sht_sched_map u_map (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_eclass_cfg(i_eclass_cfg),
      .i_restart   (commit_d2_r),
      .o_valid     (map_valid),
      .o_port      (map_port),
      .o_sweeping  (map_sweeping)
  );

  // queue state
  logic [NUM_QUEUES-1:0] backlog_r;
  logic [NUM_QUEUES-1:0] backlog_nxt;
  logic [NUM_QUEUES-1:0] busy_r;
  logic [NUM_QUEUES-1:0] busy_nxt;
  logic [NUM_QUEUES-1:0] newest_deq_r;
  logic [NUM_QUEUES-1:0] newest_deq_nxt;

  // per-port hold, lookahead and search state
  port_set_t hold_valid_r;
  port_set_t hold_valid_nxt;
  port_set_t hold_young_r;
  port_set_t hold_young_nxt;
  qid_t hold_qid_r[NUM_PORTS];
  qid_t hold_qid_nxt[NUM_PORTS];
  pkt_beats_t hold_beats_r[NUM_PORTS];
  pkt_beats_t hold_beats_nxt[NUM_PORTS];
  port_set_t next_valid_r;
  port_set_t next_valid_nxt;
  qid_t next_qid_r[NUM_PORTS];
  qid_t next_qid_nxt[NUM_PORTS];
  pkt_beats_t next_beats_r[NUM_PORTS];
  pkt_beats_t next_beats_nxt[NUM_PORTS];
  qid_t last_r[NUM_PORTS];
  qid_t last_nxt[NUM_PORTS];
  port_set_t idle_r;
  port_set_t idle_nxt;
  port_set_t dirty_r;
  port_set_t dirty_nxt;
  port_set_t quiet;
  port_set_t asleep;
  port_set_t search_above_r;

  // search pipeline
  port_set_t s2_here;
  port_set_t s3_here;
  port_set_t search_request;
  port_set_t search_grant;
  logic search_start;
  port_t search_port;
  qid_t search_last;
  logic s3_follow;
  logic [NUM_QUEUES-1:0] candidate;
  logic enq_joins;
  logic deq_joins;
  logic s2_valid;
  port_t s2_port;
  logic s2_found;
  qid_t s2_qid;

  logic s3_valid_r;
  port_t s3_port_r;
  logic s3_found_r;
  qid_t s3_qid_r;
  logic s3_hit;
  logic [HIGH_SIZE-1:0] s3_high_hot;
  logic [LOW_SIZE-1:0] s3_low_hot;
  pkt_bytes_t enq_bytes_rd;
  pkt_bytes_t deq_bytes_rd;
  pkt_bytes_t s3_bytes;
  logic s3_backlog;
  logic s3_take;
  pkt_beats_t s3_beats;

  logic evt_enq_d1_r;
  qm_evt_t evt_enq_d1_data_r;
  logic evt_deq_d1_r;
  qm_evt_t evt_deq_d1_data_r;
  logic h_cells_unused;

  assign h_cells_unused = ^{evt_enq_d1_data_r.h_cells, evt_deq_d1_data_r.h_cells};

  // launch
  port_set_t eligible;
  port_set_t fits;
  port_set_t launch_grant;
  logic launch;
  port_t launch_port;
  qid_t launch_qid;
  port_set_t launch_above_r;
  logic [HISTORY-1:0] hist_valid_r;
  qid_t hist_qid_r[HISTORY];
  port_t hist_port_r[HISTORY];

  // events per port
  port_set_t deq_hist_port;
  logic deq_recent;
  port_set_t catch_deq;
  pkt_beats_t deq_beats;
  port_set_t enq_for_port;
  port_set_t deq_for_port;
  port_set_t event_for_port;

  // credits
  credit_t credit_r[NUM_PORTS];
  credit_t credit_nxt[NUM_PORTS];
  port_set_t spent_r;
  pkt_beats_t spent_beats_r[NUM_PORTS];
  logic [CREDIT_W-1:0] credit_init_r[NUM_PORTS];

  // head bytes, one table per event source, newest_deq_r picks the live copy
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PKT_BYTES_W)
  ) u_enq_bytes (
      .i_clk  (i_clk),
      .i_re   (s2_valid && s2_found),
      .i_raddr(s2_qid),
      .o_rdata(enq_bytes_rd),
      .i_we   (i_evt_enq_valid),
      .i_waddr(i_evt_enq.qid),
      .i_wdata(i_evt_enq.head_bytes)
  );

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PKT_BYTES_W)
  ) u_deq_bytes (
      .i_clk  (i_clk),
      .i_re   (s2_valid && s2_found),
      .i_raddr(s2_qid),
      .o_rdata(deq_bytes_rd),
      .i_we   (i_evt_deq_valid),
      .i_waddr(i_evt_deq.qid),
      .i_wdata(i_evt_deq.head_bytes)
  );

  // launch arbitration
  // The relaunch gap is kept by hold_young_r, set when a queue is caught back one cycle after its
  // launch, so no queue compare sits in front of the grant and the queue manager's RAM address.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fits[p] = credit_r[p] >= credit_t'(hold_beats_r[p]);
      eligible[p] = hold_valid_r[p] && !hold_young_r[p] && !spent_r[p] && fits[p] && i_deq_ready[p];
    end
    launch_grant = rr_grant(eligible, launch_above_r);
    launch = |eligible;
    launch_port = port_of(launch_grant);
    launch_qid = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      launch_qid = launch_qid | (hold_qid_r[p] & {QID_W{launch_grant[p]}});
    end
  end

  assign o_launch_valid = launch;
  assign o_launch_qid   = launch_qid;
  assign o_launch_port  = launch_port;

  // events: the deq port comes from the launch history, the enq port from the map
  always_comb begin
    deq_beats  = beats_of(i_evt_deq.head_bytes);
    deq_recent = hist_valid_r[0] && hist_qid_r[0] == i_evt_deq.qid;
    for (int p = 0; p < NUM_PORTS; p++) begin
      deq_hist_port[p] = 1'b0;
      for (int h = 0; h < HISTORY; h++) begin
        if (hist_valid_r[h] && hist_port_r[h] == port_t'(p) && hist_qid_r[h] == i_evt_deq.qid) begin
          deq_hist_port[p] = 1'b1;
        end
      end

      // a port that knows no other candidate takes its launched queue straight back
      quiet[p] = s3_valid_r && s3_port_r == port_t'(p) && !s3_found_r && !dirty_r[p];
      asleep[p] = idle_r[p] || quiet[p];
      catch_deq[p] = i_evt_deq_valid && i_evt_deq.backlog && deq_hist_port[p] && asleep[p]
          && !hold_valid_r[p] && !next_valid_r[p];

      // only events that bring a candidate wake a port
      enq_for_port[p] = i_evt_enq_valid && i_evt_enq.backlog && map_valid[i_evt_enq.qid]
          && map_port[i_evt_enq.qid] == port_t'(p);
      deq_for_port[p] = i_evt_deq_valid && i_evt_deq.backlog && !catch_deq[p]
          && map_valid[i_evt_deq.qid] && map_port[i_evt_deq.qid] == port_t'(p);
      event_for_port[p] = enq_for_port[p] || deq_for_port[p] || map_sweeping;
    end
  end

  // search stage 1: port, starting point and candidates
  // A port may start a search while its previous one is in stage 3. The new search starts after
  // the queue in stage 3 and leaves it out, because that queue is not marked busy yet.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      slot_cnt_t used;
      logic found_here;
      s2_here[p] = s2_valid && s2_port == port_t'(p);
      s3_here[p] = s3_valid_r && s3_port_r == port_t'(p);
      found_here = s3_here[p] && s3_found_r;
      used = slot_cnt_t'(hold_valid_r[p]) + slot_cnt_t'(next_valid_r[p]) + slot_cnt_t'(found_here);
      search_request[p] = !asleep[p] && !s2_here[p] && used < slot_cnt_t'(PORT_SLOTS);
    end
    search_grant = rr_grant(search_request, search_above_r);
    search_start = |search_request;
    search_port = port_of(search_grant);
    s3_hit = s3_valid_r && s3_found_r;
    s3_follow = s3_hit && |(search_grant & s3_here);
    search_last = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      search_last = search_last | (last_r[p] & {QID_W{search_grant[p]}});
    end
    if (s3_follow) begin
      search_last = s3_qid_r;
    end
  end

  // the queue in stage 3, decoded in two halves
  always_comb begin
    for (int h = 0; h < HIGH_SIZE; h++) begin
      s3_high_hot[h] = s3_qid_r[QID_W-1:LOW_W] == (QID_W - LOW_W)'(h);
    end
    for (int l = 0; l < LOW_SIZE; l++) begin
      s3_low_hot[l] = s3_qid_r[LOW_W-1:0] == LOW_W'(l);
    end
  end

  // events of this cycle join the candidates at once, to save a cycle on every relaunch
  always_comb begin
    enq_joins = i_evt_enq_valid && i_evt_enq.backlog;
    deq_joins = i_evt_deq_valid && i_evt_deq.backlog && !(|catch_deq);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      candidate[q] = ((backlog_r[q] && !busy_r[q])
          || (enq_joins && i_evt_enq.qid == qid_t'(q))
          || (deq_joins && i_evt_deq.qid == qid_t'(q)))
          && map_valid[q] && map_port[q] == search_port
          && !(s3_hit && s3_high_hot[q/LOW_SIZE] && s3_low_hot[q%LOW_SIZE]);
    end
  end

  // search stages 1 and 2: rotating find-first-set after the last queue selected
  sht_sched_ffs u_ffs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (search_start),
      .i_port     (search_port),
      .i_last     (search_last),
      .i_candidate(candidate),
      .o_valid    (s2_valid),
      .o_port     (s2_port),
      .o_found    (s2_found),
      .o_qid      (s2_qid)
  );

  // search stage 3: head bytes with bypass of the last two cycles of events
  always_comb begin
    s3_bytes   = newest_deq_r[s3_qid_r] ? deq_bytes_rd : enq_bytes_rd;
    s3_backlog = backlog_r[s3_qid_r];
    if (evt_enq_d1_r && evt_enq_d1_data_r.qid == s3_qid_r) begin
      s3_bytes   = evt_enq_d1_data_r.head_bytes;
      s3_backlog = evt_enq_d1_data_r.backlog;
    end
    if (evt_deq_d1_r && evt_deq_d1_data_r.qid == s3_qid_r) begin
      s3_bytes   = evt_deq_d1_data_r.head_bytes;
      s3_backlog = evt_deq_d1_data_r.backlog;
    end
    if (i_evt_enq_valid && i_evt_enq.qid == s3_qid_r) begin
      s3_bytes   = i_evt_enq.head_bytes;
      s3_backlog = i_evt_enq.backlog;
    end
    if (i_evt_deq_valid && i_evt_deq.qid == s3_qid_r) begin
      s3_bytes   = i_evt_deq.head_bytes;
      s3_backlog = i_evt_deq.backlog;
    end
    s3_beats = beats_of(s3_bytes);
    s3_take  = s3_hit && s3_backlog && !busy_r[s3_qid_r];
  end

  // per-port hold and lookahead
  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_young_nxt = '0;
    hold_qid_nxt   = hold_qid_r;
    hold_beats_nxt = hold_beats_r;
    next_valid_nxt = next_valid_r;
    next_qid_nxt   = next_qid_r;
    next_beats_nxt = next_beats_r;
    last_nxt       = last_r;
    idle_nxt       = idle_r;
    dirty_nxt      = dirty_r;

    for (int p = 0; p < NUM_PORTS; p++) begin
      logic hold_free;
      logic result_take;

      hold_free   = !hold_valid_r[p] || launch_grant[p];
      result_take = s3_take && s3_here[p];

      // hold refills from the lookahead, then a search result, then a caught queue
      if (hold_free) begin
        hold_valid_nxt[p] = 1'b0;
        if (next_valid_r[p]) begin
          hold_valid_nxt[p] = 1'b1;
          hold_qid_nxt[p]   = next_qid_r[p];
          hold_beats_nxt[p] = next_beats_r[p];
          next_valid_nxt[p] = 1'b0;
        end else if (result_take) begin
          hold_valid_nxt[p] = 1'b1;
          hold_qid_nxt[p]   = s3_qid_r;
          hold_beats_nxt[p] = s3_beats;
        end else if (catch_deq[p]) begin
          hold_valid_nxt[p] = 1'b1;
          hold_young_nxt[p] = deq_recent;
          hold_qid_nxt[p]   = i_evt_deq.qid;
          hold_beats_nxt[p] = deq_beats;
        end
      end
      if (result_take && !(hold_free && !next_valid_r[p])) begin
        next_valid_nxt[p] = 1'b1;
        next_qid_nxt[p]   = s3_qid_r;
        next_beats_nxt[p] = s3_beats;
      end

      // round robin restarts after every queue found
      if (s3_here[p] && s3_found_r) begin
        last_nxt[p] = s3_qid_r;
      end
      if (catch_deq[p]) begin
        last_nxt[p] = i_evt_deq.qid;
      end

      // a port that found nothing sleeps until an event brings a candidate
      if (quiet[p]) begin
        idle_nxt[p] = 1'b1;
      end
      if (search_grant[p]) begin
        dirty_nxt[p] = 1'b0;
        idle_nxt[p]  = 1'b0;
      end
      if (event_for_port[p]) begin
        dirty_nxt[p] = 1'b1;
        idle_nxt[p]  = 1'b0;
      end
    end
  end

  // queue bitmaps
  always_comb begin
    backlog_nxt = backlog_r;
    busy_nxt = busy_r;
    newest_deq_nxt = newest_deq_r;
    if (i_evt_enq_valid) begin
      backlog_nxt[i_evt_enq.qid] = i_evt_enq.backlog;
      newest_deq_nxt[i_evt_enq.qid] = 1'b0;
    end
    if (i_evt_deq_valid) begin
      backlog_nxt[i_evt_deq.qid] = i_evt_deq.backlog;
      newest_deq_nxt[i_evt_deq.qid] = 1'b1;
      if (!(|catch_deq)) begin
        busy_nxt[i_evt_deq.qid] = 1'b0;
      end
    end
    if (s3_take) begin
      busy_nxt[s3_qid_r] = 1'b1;
    end
  end

  // credits
  // A launch is charged in the next cycle, from registers, to keep the grant out of the adders.
  // The port may not launch in that cycle, so its check never sees the stale count.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_nxt[p] = credit_r[p];
      if (spent_r[p]) begin
        credit_nxt[p] = credit_nxt[p] - credit_t'(spent_beats_r[p]);
      end
      if (i_credit_return[p]) begin
        credit_nxt[p] = credit_nxt[p] + credit_t'(1);
      end
      if (commit_d1_r) begin
        credit_nxt[p] = credit_nxt[p] + credit_t'(i_port_cfg[p].credit_init)
            - credit_t'(credit_init_r[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      busy_r <= '0;
      newest_deq_r <= '0;
      hold_valid_r <= '0;
      hold_young_r <= '0;
      spent_r <= '0;
      next_valid_r <= '0;
      idle_r <= '0;
      dirty_r <= '1;
      search_above_r <= '1;
      launch_above_r <= '1;
      s3_valid_r <= 1'b0;
      evt_enq_d1_r <= 1'b0;
      evt_deq_d1_r <= 1'b0;
      hist_valid_r <= '0;
      commit_d1_r <= 1'b0;
      commit_d2_r <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        last_r[p] <= '1;
        credit_r[p] <= credit_t'(i_port_cfg[p].credit_init);
        credit_init_r[p] <= i_port_cfg[p].credit_init;
      end
    end else begin
      backlog_r <= backlog_nxt;
      busy_r <= busy_nxt;
      newest_deq_r <= newest_deq_nxt;
      hold_valid_r <= hold_valid_nxt;
      hold_young_r <= hold_young_nxt;
      spent_r <= launch_grant;
      next_valid_r <= next_valid_nxt;
      idle_r <= idle_nxt;
      dirty_r <= dirty_nxt;
      if (search_start) begin
        search_above_r <= rr_above(search_grant);
      end
      if (launch) begin
        launch_above_r <= rr_above(launch_grant);
      end
      s3_valid_r   <= s2_valid;
      evt_enq_d1_r <= i_evt_enq_valid;
      evt_deq_d1_r <= i_evt_deq_valid;
      hist_valid_r <= {hist_valid_r[HISTORY-2:0], launch};
      commit_d1_r  <= i_commit;
      commit_d2_r  <= commit_d1_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        last_r[p]   <= last_nxt[p];
        credit_r[p] <= credit_nxt[p];
        if (commit_d1_r) begin
          credit_init_r[p] <= i_port_cfg[p].credit_init;
        end
      end
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    hold_qid_r <= hold_qid_nxt;
    hold_beats_r <= hold_beats_nxt;
    spent_beats_r <= hold_beats_r;
    next_qid_r <= next_qid_nxt;
    next_beats_r <= next_beats_nxt;
    s3_port_r <= s2_port;
    s3_found_r <= s2_found;
    s3_qid_r <= s2_qid;
    evt_enq_d1_data_r <= i_evt_enq;
    evt_deq_d1_data_r <= i_evt_deq;
    hist_qid_r[0] <= launch_qid;
    hist_port_r[0] <= launch_port;
    for (int h = 1; h < HISTORY; h++) begin
      hist_qid_r[h]  <= hist_qid_r[h-1];
      hist_port_r[h] <= hist_port_r[h-1];
    end
  end

`ifndef SYNTHESIS
  port_set_t lowered_r;

  // a commit that lowers credit_init may leave credits below zero until returns catch up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lowered_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_d1_r && i_port_cfg[p].credit_init < credit_init_r[p]) begin
          lowered_r[p] <= 1'b1;
        end else if (credit_r[p] >= 0) begin
          lowered_r[p] <= 1'b0;
        end
      end
    end
  end

  a_launch_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> backlog_r[launch_qid])
  else $error("sht_sched: launch of an empty queue %0d", launch_qid);

  a_launch_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (launch_grant & spent_r) == '0)
  else $error("sht_sched: port %0d launched in two consecutive cycles", launch_port);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_launch_checks
    a_launch_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        launch_grant[p] |-> credit_r[p] >= credit_t'(hold_beats_r[p]))
    else $error("sht_sched: launch over credits on port %0d", p);
  end

  a_launch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (launch_grant & ~i_deq_ready) == '0)
  else $error("sht_sched: launch to a port the dequeue cannot take");

  a_launch_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> launch_port < port_t'(NUM_PORTS))
  else $error("sht_sched: launch port out of range");

  a_one_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      launch_grant
  ) && (launch == |launch_grant))
  else $error("sht_sched: launch grant is not one port");

  a_one_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      search_grant
  ) && (search_start == |search_grant))
  else $error("sht_sched: search grant is not one port");

  a_relaunch_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> !((hist_valid_r[0] && hist_qid_r[0] == launch_qid)
      || (hist_valid_r[HISTORY-1] && hist_qid_r[HISTORY-1] == launch_qid)))
  else $error("sht_sched: queue %0d launched within the relaunch gap", launch_qid);

  a_deq_event_after_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_deq_valid |-> busy_r[i_evt_deq.qid])
  else $error("sht_sched: deq event for queue %0d that was not launched", i_evt_deq.qid);

  a_one_catch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(catch_deq))
  else $error("sht_sched: deq event caught by two ports");

  a_take_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_hit && s3_backlog |-> !busy_r[s3_qid_r])
  else $error("sht_sched: search found queue %0d already held or in flight", s3_qid_r);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_credit_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[p] >= 0 || lowered_r[p])
    else $error("sht_sched: credits of port %0d below zero", p);

    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_r[p] <= credit_t'(credit_init_r[p]) || commit_d1_r)
    else $error("sht_sched: credits of port %0d above credit_init", p);

    a_held_queue_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_valid_r[p] |-> busy_r[hold_qid_r[p]] && backlog_r[hold_qid_r[p]])
    else $error("sht_sched: port %0d holds queue %0d without its state", p, hold_qid_r[p]);

    a_next_queue_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        next_valid_r[p] |-> busy_r[next_qid_r[p]] && backlog_r[next_qid_r[p]])
    else $error("sht_sched: port %0d lookahead queue %0d without its state", p, next_qid_r[p]);

    a_next_needs_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r[p] |-> hold_valid_r[p])
    else $error("sht_sched: port %0d lookahead without a hold", p);

    a_no_event_for_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(hold_valid_r[p] && i_evt_enq_valid && i_evt_enq.qid == hold_qid_r[p])
        && !(next_valid_r[p] && i_evt_enq_valid && i_evt_enq.qid == next_qid_r[p]))
    else $error("sht_sched: enq event for queue held by port %0d", p);

    a_one_search_per_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_here[p] && s3_here[p]))
    else $error("sht_sched: port %0d has searches in stages 2 and 3", p);

    a_idle_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        idle_r[p] |-> !s2_here[p] && !s3_here[p])
    else $error("sht_sched: idle port %0d with a search in flight", p);

    a_result_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s3_take && s3_here[p] |-> !next_valid_r[p] || !hold_valid_r[p] || launch_grant[p])
    else $error("sht_sched: port %0d search result with no free slot", p);

    a_young_one_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_young_r[p] |-> hold_valid_r[p] && !launch_grant[p] ##1 !hold_young_r[p])
    else $error("sht_sched: port %0d hold blocked past the relaunch gap", p);
  end
`endif

endmodule
