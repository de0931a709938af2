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

  typedef logic signed [CREDIT_S_W-1:0] credit_t;

  // pause gating and class fields join with the class level
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_ECLASS-1:0] pause_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign pause_unused = i_pause;

  // round robin over ports, lowest offset from start wins
  function automatic port_t rr_port(logic [NUM_PORTS-1:0] request, port_t start);
    port_t choice;
    choice = '0;
    for (int i = NUM_PORTS - 1; i >= 0; i--) begin
      logic [PORT_W:0] slot;
      slot = {1'b0, start} + (PORT_W + 1)'(i);
      if (slot >= (PORT_W + 1)'(NUM_PORTS)) begin
        slot = slot - (PORT_W + 1)'(NUM_PORTS);
      end
      if (request[slot[PORT_W-1:0]]) begin
        choice = slot[PORT_W-1:0];
      end
    end
    return choice;
  endfunction

  function automatic port_t port_after(port_t port);
    return (port == port_t'(NUM_PORTS - 1)) ? '0 : port + 1'b1;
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
  logic [NUM_PORTS-1:0] hold_valid_r;
  logic [NUM_PORTS-1:0] hold_valid_nxt;
  qid_t hold_qid_r[NUM_PORTS];
  qid_t hold_qid_nxt[NUM_PORTS];
  pkt_beats_t hold_beats_r[NUM_PORTS];
  pkt_beats_t hold_beats_nxt[NUM_PORTS];
  logic [NUM_PORTS-1:0] next_valid_r;
  logic [NUM_PORTS-1:0] next_valid_nxt;
  qid_t next_qid_r[NUM_PORTS];
  qid_t next_qid_nxt[NUM_PORTS];
  pkt_beats_t next_beats_r[NUM_PORTS];
  pkt_beats_t next_beats_nxt[NUM_PORTS];
  qid_t pointer_r[NUM_PORTS];
  qid_t pointer_nxt[NUM_PORTS];
  logic [NUM_PORTS-1:0] search_r;
  logic [NUM_PORTS-1:0] search_nxt;
  logic [NUM_PORTS-1:0] idle_r;
  logic [NUM_PORTS-1:0] idle_nxt;
  logic [NUM_PORTS-1:0] dirty_r;
  logic [NUM_PORTS-1:0] dirty_nxt;
  logic [NUM_PORTS-1:0] park_valid_r;
  logic [NUM_PORTS-1:0] park_valid_nxt;
  qid_t park_qid_r[NUM_PORTS];
  qid_t park_qid_nxt[NUM_PORTS];
  pkt_beats_t park_beats_r[NUM_PORTS];
  pkt_beats_t park_beats_nxt[NUM_PORTS];
  port_t search_rr_r;
  port_t search_rr_nxt;

  // search pipeline
  logic [NUM_PORTS-1:0] search_request;
  logic search_start;
  port_t search_port;
  qid_t search_pointer;
  logic [NUM_QUEUES-1:0] candidate;
  logic s2_valid;
  port_t s2_port;
  logic s2_found;
  qid_t s2_qid;

  logic s3_valid_r;
  port_t s3_port_r;
  logic s3_found_r;
  qid_t s3_qid_r;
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

  // launch
  logic [NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0] fits;
  logic [NUM_PORTS-1:0] gap_hit;
  logic launch;
  port_t launch_port;
  qid_t launch_qid;
  pkt_beats_t launch_beats;
  port_t launch_rr_r;
  logic [HISTORY-1:0] hist_valid_r;
  qid_t hist_qid_r[HISTORY];
  port_t hist_port_r[HISTORY];

  // events per port
  logic [NUM_PORTS-1:0] deq_hist_port;
  logic [NUM_PORTS-1:0] catch_deq;
  logic [NUM_PORTS-1:0] result_now;
  logic [NUM_PORTS-1:0] alone_now;
  logic park_release;
  qid_t park_release_qid;
  pkt_beats_t deq_beats;
  logic [NUM_PORTS-1:0] enq_for_port;
  logic [NUM_PORTS-1:0] deq_for_port;
  logic [NUM_PORTS-1:0] event_for_port;

  // credits
  credit_t credit_r[NUM_PORTS];
  credit_t credit_nxt[NUM_PORTS];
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
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fits[p] = credit_r[p] >= credit_t'(hold_beats_r[p]);
      gap_hit[p] = 1'b0;
      for (int h = 0; h < HISTORY; h++) begin
        if (hist_valid_r[h] && hist_qid_r[h] == hold_qid_r[p]) begin
          gap_hit[p] = 1'b1;
        end
      end
      eligible[p] = hold_valid_r[p] && fits[p] && i_deq_ready[p] && !gap_hit[p];
    end
    launch = |eligible;
    launch_port = rr_port(eligible, launch_rr_r);
    launch_qid = hold_qid_r[launch_port];
    launch_beats = hold_beats_r[launch_port];
  end

  assign o_launch_valid = launch;
  assign o_launch_qid   = launch_qid;
  assign o_launch_port  = launch_port;

  // events: the deq port comes from the launch history, the enq port from the map
  always_comb begin
    deq_beats = beats_of(i_evt_deq.head_bytes);
    for (int p = 0; p < NUM_PORTS; p++) begin
      deq_hist_port[p] = 1'b0;
      for (int h = 0; h < HISTORY; h++) begin
        if (hist_valid_r[h] && hist_port_r[h] == port_t'(p) && hist_qid_r[h] == i_evt_deq.qid) begin
          deq_hist_port[p] = 1'b1;
        end
      end
      enq_for_port[p] = i_evt_enq_valid && map_valid[i_evt_enq.qid]
          && map_port[i_evt_enq.qid] == port_t'(p);
      result_now[p] = s3_valid_r && s3_port_r == port_t'(p);
      alone_now[p] = idle_r[p] || (result_now[p] && !s3_take);

      // a port left with nothing keeps the queue it just launched
      catch_deq[p] = i_evt_deq_valid && i_evt_deq.backlog && deq_hist_port[p]
          && !hold_valid_r[p] && !next_valid_r[p] && !park_valid_r[p]
          && !(result_now[p] && s3_take);
      deq_for_port[p] = i_evt_deq_valid && !catch_deq[p] && map_valid[i_evt_deq.qid]
          && map_port[i_evt_deq.qid] == port_t'(p);
      event_for_port[p] = enq_for_port[p] || deq_for_port[p] || map_sweeping;
    end
  end

  // one search result per cycle, so at most one parked queue is let go
  always_comb begin
    park_release = 1'b0;
    park_release_qid = park_qid_r[s3_port_r];
    if (s3_take && park_valid_r[s3_port_r]) begin
      park_release = 1'b1;
    end
  end

  // candidates of the searched port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      search_request[p] = !next_valid_r[p] && !search_r[p] && (!idle_r[p] || park_valid_r[p]);
    end
    search_start = |search_request;
    search_port = rr_port(search_request, search_rr_r);
    search_pointer = pointer_r[search_port];
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      candidate[q] = backlog_r[q] && !busy_r[q] && map_valid[q] && map_port[q] == search_port;
    end
  end

  // search stages 1 and 2: rotating find-first-set from the port pointer
  sht_sched_ffs u_ffs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (search_start),
      .i_port     (search_port),
      .i_pointer  (search_pointer),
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
    s3_take  = s3_valid_r && s3_found_r && s3_backlog && !busy_r[s3_qid_r];
  end

  // per-port hold and lookahead
  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_qid_nxt   = hold_qid_r;
    hold_beats_nxt = hold_beats_r;
    next_valid_nxt = next_valid_r;
    next_qid_nxt   = next_qid_r;
    next_beats_nxt = next_beats_r;
    park_valid_nxt = park_valid_r;
    park_qid_nxt   = park_qid_r;
    park_beats_nxt = park_beats_r;
    pointer_nxt    = pointer_r;
    search_nxt     = search_r;
    idle_nxt       = idle_r;
    dirty_nxt      = dirty_r;
    search_rr_nxt  = search_rr_r;

    for (int p = 0; p < NUM_PORTS; p++) begin
      logic hold_free;
      logic have_back;
      qid_t back_qid;
      pkt_beats_t back_beats;

      hold_free = !hold_valid_r[p] || (launch && launch_port == port_t'(p));
      if (hold_free) begin
        hold_valid_nxt[p] = 1'b0;
      end

      // lookahead moves up
      if (hold_free && next_valid_r[p]) begin
        hold_valid_nxt[p] = 1'b1;
        hold_qid_nxt[p]   = next_qid_r[p];
        hold_beats_nxt[p] = next_beats_r[p];
        next_valid_nxt[p] = 1'b0;
      end

      // the launched queue coming back, now or parked earlier
      have_back  = catch_deq[p] || park_valid_r[p];
      back_qid   = park_valid_r[p] ? park_qid_r[p] : i_evt_deq.qid;
      back_beats = park_valid_r[p] ? park_beats_r[p] : deq_beats;

      if (result_now[p] && s3_take) begin
        // another queue was found, and a parked queue rejoins the round robin
        pointer_nxt[p] = s3_qid_r + 1'b1;
        if (hold_free && !next_valid_r[p]) begin
          hold_valid_nxt[p] = 1'b1;
          hold_qid_nxt[p]   = s3_qid_r;
          hold_beats_nxt[p] = s3_beats;
        end else begin
          next_valid_nxt[p] = 1'b1;
          next_qid_nxt[p]   = s3_qid_r;
          next_beats_nxt[p] = s3_beats;
        end
        park_valid_nxt[p] = 1'b0;
      end else if (have_back && alone_now[p] && !enq_for_port[p]) begin
        hold_valid_nxt[p] = 1'b1;
        hold_qid_nxt[p]   = back_qid;
        hold_beats_nxt[p] = back_beats;
        pointer_nxt[p]    = back_qid + 1'b1;
        park_valid_nxt[p] = 1'b0;
      end else if (catch_deq[p]) begin
        park_valid_nxt[p] = 1'b1;
        park_qid_nxt[p]   = i_evt_deq.qid;
        park_beats_nxt[p] = deq_beats;
      end

      if (result_now[p]) begin
        search_nxt[p] = 1'b0;
        idle_nxt[p]   = !s3_found_r && !dirty_r[p];
      end

      if (search_start && search_port == port_t'(p)) begin
        search_nxt[p] = 1'b1;
        dirty_nxt[p]  = 1'b0;
      end
      if (event_for_port[p]) begin
        dirty_nxt[p] = 1'b1;
        idle_nxt[p]  = 1'b0;
      end
    end

    if (search_start) begin
      search_rr_nxt = port_after(search_port);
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
    if (park_release) begin
      busy_nxt[park_release_qid] = 1'b0;
    end
    if (s3_take) begin
      busy_nxt[s3_qid_r] = 1'b1;
    end
  end

  // credits
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_nxt[p] = credit_r[p];
      if (launch && launch_port == port_t'(p)) begin
        credit_nxt[p] = credit_nxt[p] - credit_t'(launch_beats);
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
      next_valid_r <= '0;
      park_valid_r <= '0;
      search_r <= '0;
      idle_r <= '0;
      dirty_r <= '1;
      search_rr_r <= '0;
      launch_rr_r <= '0;
      s3_valid_r <= 1'b0;
      evt_enq_d1_r <= 1'b0;
      evt_deq_d1_r <= 1'b0;
      hist_valid_r <= '0;
      commit_d1_r <= 1'b0;
      commit_d2_r <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        pointer_r[p] <= '0;
        credit_r[p] <= credit_t'(i_port_cfg[p].credit_init);
        credit_init_r[p] <= i_port_cfg[p].credit_init;
      end
    end else begin
      backlog_r <= backlog_nxt;
      busy_r <= busy_nxt;
      newest_deq_r <= newest_deq_nxt;
      hold_valid_r <= hold_valid_nxt;
      next_valid_r <= next_valid_nxt;
      park_valid_r <= park_valid_nxt;
      search_r <= search_nxt;
      idle_r <= idle_nxt;
      dirty_r <= dirty_nxt;
      search_rr_r <= search_rr_nxt;
      if (launch) begin
        launch_rr_r <= port_after(launch_port);
      end
      s3_valid_r   <= s2_valid;
      evt_enq_d1_r <= i_evt_enq_valid;
      evt_deq_d1_r <= i_evt_deq_valid;
      hist_valid_r <= {hist_valid_r[HISTORY-2:0], launch};
      commit_d1_r  <= i_commit;
      commit_d2_r  <= commit_d1_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        pointer_r[p] <= pointer_nxt[p];
        credit_r[p]  <= credit_nxt[p];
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
    next_qid_r <= next_qid_nxt;
    next_beats_r <= next_beats_nxt;
    park_qid_r <= park_qid_nxt;
    park_beats_r <= park_beats_nxt;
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
  localparam int unsigned PARK_BOUND = 2 * NUM_PORTS + 4;

  logic [NUM_PORTS-1:0] lowered_r;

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

  a_launch_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> credit_r[launch_port] >= credit_t'(launch_beats))
  else $error("sht_sched: launch over credits on port %0d", launch_port);

  a_launch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> i_deq_ready[launch_port])
  else $error("sht_sched: launch to a port the dequeue cannot take");

  a_launch_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> launch_port < port_t'(NUM_PORTS))
  else $error("sht_sched: launch port out of range");

  a_one_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      eligible & (NUM_PORTS'(launch) << launch_port)
  ))
  else $error("sht_sched: more than one launch in a cycle");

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

  a_idle_without_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (idle_r & search_r) == '0)
  else $error("sht_sched: idle port with a search in flight");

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

    a_park_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        park_valid_r[p] |-> !hold_valid_r[p] && !next_valid_r[p] && busy_r[park_qid_r[p]])
    else $error("sht_sched: port %0d parked queue beside a hold", p);

    a_park_resolves :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        park_valid_r[p] |-> ##[0:PARK_BOUND] !park_valid_r[p])
    else $error("sht_sched: port %0d parked queue never placed", p);

    a_no_event_for_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(hold_valid_r[p] && i_evt_enq_valid && i_evt_enq.qid == hold_qid_r[p])
        && !(next_valid_r[p] && i_evt_enq_valid && i_evt_enq.qid == next_qid_r[p]))
    else $error("sht_sched: enq event for queue held by port %0d", p);

    a_next_needs_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r[p] |-> hold_valid_r[p])
    else $error("sht_sched: port %0d lookahead without a hold", p);
  end
`endif

endmodule
