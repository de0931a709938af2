module sht_sched_queue
  import sht_pkg::*;
  import sht_sched_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  eclass_cfg_t                  i_eclass_cfg   [NUM_ECLASS],
    input  logic                         i_commit,
    input  logic                         i_evt_enq_valid,
    input  qm_evt_t                      i_evt_enq,
    input  logic                         i_evt_deq_valid,
    input  qm_evt_t                      i_evt_deq,
    output logic                         o_qcfg_rd_valid,
    output qid_t                         o_qcfg_rd_qid,
    input  qcfg_t                        i_qcfg,
    input  logic                         i_launch_valid,
    input  eclass_t                      i_launch_class,
    input  qid_t                         i_launch_qid,
    input  pkt_bytes_t                   i_launch_bytes,
    input  logic                         i_catch_valid,
    input  eclass_t                      i_catch_class,
    output logic        [NUM_ECLASS-1:0] o_cand_valid,
    output qid_t                         o_cand_qid     [NUM_ECLASS],
    output pkt_bytes_t                   o_cand_bytes   [NUM_ECLASS],
    output logic        [NUM_ECLASS-1:0] o_catch_ready,
    output logic        [NUM_ECLASS-1:0] o_catch_hit,
    output deficit_t                     o_cache_deficit[NUM_ECLASS],
    output logic        [NUM_ECLASS-1:0] o_live,
    output logic        [NUM_ECLASS-1:0] o_empty
);

  typedef enum logic [2:0] {
    VISIT_NONE   = 3'd0,
    VISIT_STRICT = 3'd1,
    VISIT_SLOW   = 3'd2,
    VISIT_COVER  = 3'd3,
    VISIT_ROUND  = 3'd4
  } visit_e;

  typedef logic [NUM_ECLASS-1:0] class_set_t;
  typedef logic [NUM_QUEUES-1:0] queue_set_t;

  function automatic class_set_t rr_grant(class_set_t request, class_set_t above_last);
    class_set_t masked;
    class_set_t pick;
    class_set_t grant;
    masked = request & above_last;
    pick   = (|masked) ? masked : request;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      grant[e] = pick[e] && (pick & class_set_t'((64'd1 << e) - 1)) == '0;
    end
    return grant;
  endfunction

  function automatic class_set_t rr_above(class_set_t grant);
    class_set_t above;
    above[0] = 1'b0;
    for (int e = 1; e < NUM_ECLASS; e++) begin
      above[e] = above[e-1] | grant[e-1];
    end
    return above;
  endfunction

  // queue to class map
  logic map_restart_r;
  logic map_sweeping;
  queue_set_t map_valid;
  eclass_t map_class[NUM_QUEUES];

  sht_sched_map u_map (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_eclass_cfg(i_eclass_cfg),
      .i_restart   (map_restart_r),
      .o_valid     (map_valid),
      .o_class     (map_class),
      .o_sweeping  (map_sweeping)
  );

  // per-queue state
  queue_set_t backlog_r;
  queue_set_t busy_r;
  queue_set_t newest_deq_r;
  queue_set_t strict_r;
  queue_set_t big_r;
  queue_set_t known_r;
  queue_set_t cover_r;
  queue_set_t owed_r;
  queue_set_t backlog_nxt;
  queue_set_t busy_nxt;
  queue_set_t newest_deq_nxt;
  queue_set_t strict_nxt;
  queue_set_t big_nxt;
  queue_set_t known_nxt;
  queue_set_t cover_nxt;
  queue_set_t owed_nxt;

  // per-class state
  class_set_t cand_valid_r;
  class_set_t cand_valid_nxt;
  qid_t cand_qid_r[NUM_ECLASS];
  qid_t cand_qid_nxt[NUM_ECLASS];
  pkt_bytes_t cand_bytes_r[NUM_ECLASS];
  pkt_bytes_t cand_bytes_nxt[NUM_ECLASS];
  class_set_t cand_strict_r;
  class_set_t cand_strict_nxt;
  qid_t pointer_r[NUM_ECLASS];
  qid_t pointer_nxt[NUM_ECLASS];
  class_set_t cache_valid_r;
  class_set_t cache_valid_nxt;
  qid_t cache_qid_r[NUM_ECLASS];
  qid_t cache_qid_nxt[NUM_ECLASS];
  deficit_t cache_def_r[NUM_ECLASS];
  deficit_t cache_def_nxt[NUM_ECLASS];
  qbytes_t cache_quantum_r[NUM_ECLASS];
  qbytes_t cache_quantum_nxt[NUM_ECLASS];
  class_set_t wait_valid_r;
  class_set_t wait_valid_nxt;
  qid_t wait_qid_r[NUM_ECLASS];
  qid_t wait_qid_nxt[NUM_ECLASS];
  class_set_t idle_r;
  class_set_t idle_nxt;
  class_set_t dirty_r;
  class_set_t dirty_nxt;
  class_set_t visiting_r;
  class_set_t visiting_nxt;
  class_set_t empty_nxt;
  class_set_t above_r;
  qid_t base_r[NUM_ECLASS];
  logic [QID_W:0] count_r[NUM_ECLASS];

  // configuration sweep
  logic sweep_active_r;
  logic sweep_reset_r;
  logic [QID_W:0] sweep_index_r;
  logic [QID_W:0] sweep_index_nxt;
  logic sweep_active_nxt;
  qid_t sweep_address_r;
  logic sweep_data_r;
  qid_t sweep_qid_r;
  logic sweeping;

  // visit pipeline
  class_set_t request;
  class_set_t grant;
  logic v0_valid;
  eclass_t v0_class;
  queue_set_t v0_eligible;
  queue_set_t v0_strict;
  queue_set_t v0_weighted;
  queue_set_t v0_cover;
  logic v0_slow;
  qid_t v0_from;

  logic v1_valid_r;
  eclass_t v1_class_r;
  logic v1_slow_r;
  queue_set_t v1_weighted_r;
  qid_t v1_pointer_r;
  logic strict_found;
  qid_t strict_qid;
  logic weighted_found;
  qid_t weighted_qid;
  logic cover_found;
  qid_t cover_qid;
  logic v1_seen;
  visit_e v1_kind;
  qid_t v1_qid;

  logic v2_valid_r;
  eclass_t v2_class_r;
  visit_e v2_kind_r;
  qid_t v2_qid_r;
  qid_t v2_pointer_r;
  queue_set_t v2_weighted_r;
  pkt_bytes_t enq_bytes_rd;
  pkt_bytes_t deq_bytes_rd;
  deficit_t deficit_rd;
  logic [QUANTUM_W-1:0] quantum_rd;
  pkt_bytes_t v2_bytes;
  qbytes_t v2_quantum;
  logic v2_cached;
  logic v2_cache_valid;
  qid_t v2_cache_qid;
  deficit_t v2_cache_def;
  qbytes_t v2_cache_quantum;
  deficit_t v2_deficit;
  deficit_t v2_failed;
  logic v2_covers;
  queue_set_t v2_passed;
  logic cache_passed;

  logic def_we;
  qid_t def_waddr;
  deficit_t def_wdata;
  logic evt_enq_d1_r;
  qm_evt_t evt_enq_d1_data_r;
  logic evt_deq_d1_r;
  qm_evt_t evt_deq_d1_data_r;
  logic strict_backlog_r;
  class_set_t deq_hit;
  class_set_t cache_hit;
  logic hit_covers;
  logic catch_off;
  /* verilator lint_off UNUSEDSIGNAL */
  logic h_cells_unused;
  logic qcfg_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // the scheduler reads the head bytes only; other units use the rest of the event and the table
  assign h_cells_unused = ^{evt_enq_d1_data_r.h_cells, evt_deq_d1_data_r.h_cells,
                            evt_enq_d1_data_r.backlog, evt_deq_d1_data_r.backlog};
  assign qcfg_unused = ^{i_qcfg.min_cells, i_qcfg.limit_cells, i_qcfg.alpha, i_qcfg.wred_profile,
                         i_qcfg.wred_en, i_qcfg.spill_en, i_qcfg.spill_th, i_qcfg.spill_exit,
                         i_qcfg.refill_target, i_qcfg.dram_weight};

  // head bytes, one table per event source, newest_deq_r picks the live copy
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PKT_BYTES_W)
  ) u_enq_bytes (
      .i_clk  (i_clk),
      .i_re   (v1_seen),
      .i_raddr(v1_qid),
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
      .i_re   (v1_seen),
      .i_raddr(v1_qid),
      .o_rdata(deq_bytes_rd),
      .i_we   (i_evt_deq_valid),
      .i_waddr(i_evt_deq.qid),
      .i_wdata(i_evt_deq.head_bytes)
  );

  // deficits of the queues that are not held in a class cache
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DEFICIT_W)
  ) u_deficit (
      .i_clk  (i_clk),
      .i_re   (v1_seen),
      .i_raddr(v1_qid),
      .o_rdata(deficit_rd),
      .i_we   (def_we),
      .i_waddr(def_waddr),
      .i_wdata(def_wdata)
  );

  // local copy of the queue quanta, refreshed by the sweep
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(QUANTUM_W)
  ) u_quantum (
      .i_clk  (i_clk),
      .i_re   (v1_seen),
      .i_raddr(v1_qid),
      .o_rdata(quantum_rd),
      .i_we   (sweep_data_r),
      .i_waddr(sweep_qid_r),
      .i_wdata(i_qcfg.quantum)
  );

  // configuration sweep after reset and after every commit
  // The read address is a copy of the counter, so the table's address fan-out stays off the
  // counter's own carry path.
  assign o_qcfg_rd_valid = sweep_active_r;
  assign o_qcfg_rd_qid   = sweep_address_r;
  assign sweeping        = sweep_active_r || sweep_data_r;

  always_comb begin
    sweep_active_nxt = sweep_active_r;
    sweep_index_nxt  = sweep_index_r;
    if (i_commit) begin
      sweep_active_nxt = 1'b1;
      sweep_index_nxt  = '0;
    end else if (sweep_active_r) begin
      sweep_index_nxt = sweep_index_r + 1'b1;
      if (sweep_index_r == (QID_W + 1)'(NUM_QUEUES - 1)) begin
        sweep_active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r  <= 1'b1;
      sweep_reset_r   <= 1'b1;
      sweep_index_r   <= '0;
      sweep_address_r <= '0;
      sweep_data_r    <= 1'b0;
      map_restart_r   <= 1'b0;
    end else begin
      sweep_data_r    <= sweep_active_r;
      map_restart_r   <= i_commit;
      sweep_active_r  <= sweep_active_nxt;
      sweep_index_r   <= sweep_index_nxt;
      sweep_address_r <= qid_t'(sweep_index_nxt);
      if (sweep_data_r && !sweep_active_r) begin
        sweep_reset_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_qid_r <= qid_t'(sweep_index_r);
  end

  // visit stage 0: one class, its queue sets and three find-first-set searches
  always_comb begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      request[e] = !cand_valid_r[e] && !wait_valid_r[e] && !idle_r[e] && !visiting_r[e];
    end
    // the map may be rebuilt under a search, which then sees each queue in its old or its new class
    if (sweep_reset_r || map_restart_r || i_commit) begin
      request = '0;
    end
    grant = rr_grant(request, above_r);
    v0_valid = |request;
    v0_class = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (grant[e]) begin
        v0_class = v0_class | eclass_t'(e);
      end
    end
    v0_from = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (grant[e]) begin
        v0_from = v0_from | (pointer_r[e] - 1'b1);
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      v0_eligible[q] = map_valid[q] && map_class[q] == v0_class && backlog_r[q] && !busy_r[q];
    end
    v0_strict   = v0_eligible & strict_r;
    v0_weighted = v0_eligible & ~strict_r;
    v0_cover    = v0_weighted & cover_r;
    v0_slow     = |(v0_weighted & ~(big_r & known_r));
  end

  sht_sched_ffs u_ffs_strict (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (v0_valid),
      .i_last     ('1),
      .i_candidate(v0_strict),
      .o_valid    (),
      .o_found    (strict_found),
      .o_qid      (strict_qid)
  );

  sht_sched_ffs u_ffs_weighted (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (v0_valid),
      .i_last     (v0_from),
      .i_candidate(v0_weighted),
      .o_valid    (),
      .o_found    (weighted_found),
      .o_qid      (weighted_qid)
  );

  sht_sched_ffs u_ffs_cover (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (v0_valid),
      .i_last     (v0_from),
      .i_candidate(v0_cover),
      .o_valid    (),
      .o_found    (cover_found),
      .o_qid      (cover_qid)
  );

  // visit stage 1: kind of visit and the reads for the chosen queue
  always_comb begin
    v1_kind = VISIT_NONE;
    v1_qid  = weighted_qid;
    if (strict_found) begin
      v1_kind = VISIT_STRICT;
      v1_qid  = strict_qid;
    end else if (weighted_found && v1_slow_r) begin
      v1_kind = VISIT_SLOW;
    end else if (cover_found) begin
      v1_kind = VISIT_COVER;
      v1_qid  = cover_qid;
    end else if (weighted_found) begin
      v1_kind = VISIT_ROUND;
    end
    v1_seen = v1_valid_r && v1_kind != VISIT_NONE;
  end

  // visit stage 2: head bytes with bypass of the last two cycles of events, and the deficit
  always_comb begin
    v2_bytes = newest_deq_r[v2_qid_r] ? deq_bytes_rd : enq_bytes_rd;
    if (evt_enq_d1_r && evt_enq_d1_data_r.qid == v2_qid_r) begin
      v2_bytes = evt_enq_d1_data_r.head_bytes;
    end
    if (evt_deq_d1_r && evt_deq_d1_data_r.qid == v2_qid_r) begin
      v2_bytes = evt_deq_d1_data_r.head_bytes;
    end
    if (i_evt_enq_valid && i_evt_enq.qid == v2_qid_r) begin
      v2_bytes = i_evt_enq.head_bytes;
    end
    if (i_evt_deq_valid && i_evt_deq.qid == v2_qid_r) begin
      v2_bytes = i_evt_deq.head_bytes;
    end
    v2_quantum = quantum_bytes(quantum_rd);
    v2_cache_valid = 1'b0;
    v2_cache_qid = '0;
    v2_cache_def = '0;
    v2_cache_quantum = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (v2_class_r == eclass_t'(e)) begin
        v2_cache_valid = cache_valid_r[e];
        v2_cache_qid = cache_qid_r[e];
        v2_cache_def = cache_def_r[e];
        v2_cache_quantum = cache_quantum_r[e];
      end
    end
    v2_cached  = v2_cache_valid && v2_cache_qid == v2_qid_r;
    v2_deficit = deficit_rd + (owed_r[v2_qid_r] ? DEFICIT_W'(v2_quantum) : '0);
    if (v2_cached) begin
      v2_deficit = v2_cache_def;
    end
    v2_failed = v2_deficit + DEFICIT_W'(v2_quantum);
    v2_covers = v2_deficit >= DEFICIT_W'(v2_bytes);

    // queues passed over by a one-step search: from the pointer up to the chosen queue, or all
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic after_pointer;
      logic before_chosen;
      after_pointer = qid_t'(q) >= v2_pointer_r;
      before_chosen = qid_t'(q) < v2_qid_r;
      if (v2_kind_r == VISIT_ROUND) begin
        v2_passed[q] = v2_weighted_r[q] && qid_t'(q) != v2_qid_r;
      end else if (v2_pointer_r <= v2_qid_r) begin
        v2_passed[q] = v2_weighted_r[q] && after_pointer && before_chosen;
      end else begin
        v2_passed[q] = v2_weighted_r[q] && (after_pointer || before_chosen);
      end
    end
    cache_passed = v2_cache_valid && v2_passed[v2_cache_qid];
  end

  // per-queue bitmaps, the deficit RAM write and per-class state
  always_comb begin
    backlog_nxt = backlog_r;
    busy_nxt = busy_r;
    newest_deq_nxt = newest_deq_r;
    strict_nxt = strict_r;
    big_nxt = big_r;
    known_nxt = known_r;
    cover_nxt = cover_r;
    owed_nxt = owed_r;
    cand_valid_nxt = cand_valid_r;
    cand_qid_nxt = cand_qid_r;
    cand_bytes_nxt = cand_bytes_r;
    cand_strict_nxt = cand_strict_r;
    pointer_nxt = pointer_r;
    cache_valid_nxt = cache_valid_r;
    cache_qid_nxt = cache_qid_r;
    cache_def_nxt = cache_def_r;
    cache_quantum_nxt = cache_quantum_r;
    wait_valid_nxt = wait_valid_r;
    wait_qid_nxt = wait_qid_r;
    idle_nxt = idle_r;
    dirty_nxt = dirty_r;
    visiting_nxt = visiting_r;
    empty_nxt = '0;
    def_we = 1'b0;
    def_waddr = '0;
    def_wdata = '0;

    // configuration sweep
    if (sweep_data_r) begin
      strict_nxt[sweep_qid_r] = i_qcfg.strict;
      big_nxt[sweep_qid_r] = quantum_big(i_qcfg.quantum);
      if (sweep_reset_r) begin
        known_nxt[sweep_qid_r] = 1'b1;
        cover_nxt[sweep_qid_r] = 1'b0;
        owed_nxt[sweep_qid_r] = 1'b0;
        def_we = 1'b1;
        def_waddr = sweep_qid_r;
      end else if (i_qcfg.strict != strict_r[sweep_qid_r]) begin
        known_nxt[sweep_qid_r] = 1'b0;
      end
    end

    // visit start; an event in the same cycle is not in the search, so it marks the class again
    if (v0_valid) begin
      visiting_nxt[v0_class] = 1'b1;
      dirty_nxt[v0_class] = 1'b0;
    end

    // launch: the candidate leaves, the class waits for the queue's event
    if (i_launch_valid) begin
      cand_valid_nxt[i_launch_class] = 1'b0;
      wait_valid_nxt[i_launch_class] = 1'b1;
      wait_qid_nxt[i_launch_class] = i_launch_qid;
      busy_nxt[i_launch_qid] = 1'b1;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        if (i_launch_class == eclass_t'(e) && !cand_strict_r[e] && cache_valid_r[e]
            && cache_qid_r[e] == i_launch_qid) begin
          cache_def_nxt[e] = cache_def_r[e] - DEFICIT_W'(i_launch_bytes);
        end
      end
    end

    // events
    if (i_evt_enq_valid) begin
      backlog_nxt[i_evt_enq.qid] = i_evt_enq.backlog;
      newest_deq_nxt[i_evt_enq.qid] = 1'b0;
      if (i_evt_enq.backlog) begin
        cover_nxt[i_evt_enq.qid] = 1'b0;
        owed_nxt[i_evt_enq.qid]  = 1'b0;
        if (map_valid[i_evt_enq.qid]) begin
          dirty_nxt[map_class[i_evt_enq.qid]] = 1'b1;
          idle_nxt[map_class[i_evt_enq.qid]]  = 1'b0;
        end
      end
    end
    if (i_evt_deq_valid) begin
      backlog_nxt[i_evt_deq.qid] = i_evt_deq.backlog;
      newest_deq_nxt[i_evt_deq.qid] = 1'b1;
      busy_nxt[i_evt_deq.qid] = 1'b0;
      if (!i_evt_deq.backlog) begin
        cover_nxt[i_evt_deq.qid] = 1'b0;
        owed_nxt[i_evt_deq.qid]  = 1'b0;
      end else if (map_valid[i_evt_deq.qid]) begin
        // after a commit the queue may have moved to a class that is not waiting for it
        dirty_nxt[map_class[i_evt_deq.qid]] = 1'b1;
        idle_nxt[map_class[i_evt_deq.qid]]  = 1'b0;
      end
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (deq_hit[e]) begin
        wait_valid_nxt[e] = 1'b0;
        dirty_nxt[e] = 1'b1;
        idle_nxt[e] = 1'b0;
        if (cache_hit[e] && !i_evt_deq.backlog) begin
          cache_def_nxt[e] = '0;
        end
      end
    end
    if ((deq_hit & cache_hit) != '0 && i_evt_deq.backlog) begin
      cover_nxt[i_evt_deq.qid] = hit_covers;
      known_nxt[i_evt_deq.qid] = !strict_r[i_evt_deq.qid];
    end
    if (i_catch_valid) begin
      cand_valid_nxt[i_catch_class] = 1'b1;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        if (i_catch_class == eclass_t'(e)) begin
          cand_qid_nxt[e] = wait_qid_r[e];
        end
      end
      cand_bytes_nxt[i_catch_class]  = i_evt_deq.head_bytes;
      cand_strict_nxt[i_catch_class] = 1'b0;
    end

    // visit result
    if (v2_valid_r) begin
      visiting_nxt[v2_class_r] = 1'b0;
      case (v2_kind_r)
        VISIT_NONE: begin
          for (int e = 0; e < NUM_ECLASS; e++) begin
            if (v2_class_r == eclass_t'(e) && !dirty_nxt[e]) begin
              idle_nxt[e] = 1'b1;
            end
          end
          empty_nxt[v2_class_r] = 1'b1;
        end
        VISIT_STRICT: begin
          cand_valid_nxt[v2_class_r]  = 1'b1;
          cand_qid_nxt[v2_class_r]    = v2_qid_r;
          cand_bytes_nxt[v2_class_r]  = v2_bytes;
          cand_strict_nxt[v2_class_r] = 1'b1;
        end
        VISIT_SLOW: begin
          known_nxt[v2_qid_r] = 1'b1;
          owed_nxt[v2_qid_r]  = 1'b0;
          if (v2_covers) begin
            cand_valid_nxt[v2_class_r] = 1'b1;
            cand_qid_nxt[v2_class_r] = v2_qid_r;
            cand_bytes_nxt[v2_class_r] = v2_bytes;
            cand_strict_nxt[v2_class_r] = 1'b0;
            pointer_nxt[v2_class_r] = v2_qid_r;
            cover_nxt[v2_qid_r] = 1'b1;
            if (!v2_cached) begin
              def_we = v2_cache_valid;
              def_waddr = v2_cache_qid;
              def_wdata = v2_cache_def;
              cache_valid_nxt[v2_class_r] = 1'b1;
              cache_qid_nxt[v2_class_r] = v2_qid_r;
              cache_def_nxt[v2_class_r] = v2_deficit;
              cache_quantum_nxt[v2_class_r] = v2_quantum;
            end
          end else begin
            pointer_nxt[v2_class_r] = v2_qid_r + 1'b1;
            cover_nxt[v2_qid_r] = v2_failed >= DEFICIT_W'(v2_bytes);
            if (v2_cached) begin
              cache_def_nxt[v2_class_r] = v2_failed;
            end else begin
              def_we = 1'b1;
              def_waddr = v2_qid_r;
              def_wdata = v2_failed;
            end
          end
        end
        default: begin
          // one-step search over quanta that cover every packet
          for (int q = 0; q < NUM_QUEUES; q++) begin
            if (v2_passed[q]) begin
              cover_nxt[q] = 1'b1;
              if (!v2_cache_valid || qid_t'(q) != v2_cache_qid) begin
                owed_nxt[q] = 1'b1;
              end
            end
          end
          cand_valid_nxt[v2_class_r] = 1'b1;
          cand_qid_nxt[v2_class_r] = v2_qid_r;
          cand_bytes_nxt[v2_class_r] = v2_bytes;
          cand_strict_nxt[v2_class_r] = 1'b0;
          pointer_nxt[v2_class_r] = v2_qid_r;
          cover_nxt[v2_qid_r] = 1'b1;
          owed_nxt[v2_qid_r] = 1'b0;
          if (v2_cached) begin
            cache_def_nxt[v2_class_r] = (v2_kind_r == VISIT_ROUND) ? v2_failed : v2_deficit;
          end else begin
            def_we = v2_cache_valid;
            def_waddr = v2_cache_qid;
            def_wdata = v2_cache_def + (cache_passed ? DEFICIT_W'(v2_cache_quantum) : '0);
            cache_valid_nxt[v2_class_r] = 1'b1;
            cache_qid_nxt[v2_class_r] = v2_qid_r;
            cache_def_nxt[v2_class_r] = (v2_kind_r == VISIT_ROUND) ? v2_failed : v2_deficit;
            cache_quantum_nxt[v2_class_r] = v2_quantum;
          end
        end
      endcase
    end

    // commit: candidates go, ranges that moved restart their pointer
    if (i_commit) begin
      cand_valid_nxt = '0;
      idle_nxt = '0;
      dirty_nxt = '1;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        if (i_eclass_cfg[e].qbase != base_r[e] || i_eclass_cfg[e].qcount != count_r[e]) begin
          pointer_nxt[e] = i_eclass_cfg[e].qbase;
        end
      end
    end
    if (i_commit || map_restart_r) begin
      visiting_nxt = '0;
    end
  end

  // class waiting for this event, and whether its cached deficit covers the new head
  always_comb begin
    hit_covers = 1'b0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      deq_hit[e]   = i_evt_deq_valid && wait_valid_r[e] && wait_qid_r[e] == i_evt_deq.qid;
      cache_hit[e] = cache_valid_r[e] && cache_qid_r[e] == i_evt_deq.qid;
      if (deq_hit[e] && cache_hit[e] && cache_def_r[e] >= DEFICIT_W'(i_evt_deq.head_bytes)) begin
        hit_covers = 1'b1;
      end
    end
  end

  // A launched queue that stays at the pointer and still covers its next packet is the class's
  // next candidate, so it can be taken straight from its event. Strict queues anywhere turn
  // this off, because the class would have to look for them first. Like a search, the catch
  // sees enqueue events from the next cycle on.
  always_comb begin
    catch_off = strict_backlog_r || sweeping || map_sweeping || map_restart_r;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      o_catch_ready[e] = wait_valid_r[e] && !cand_strict_r[e] && pointer_r[e] == wait_qid_r[e]
          && cache_valid_r[e] && cache_qid_r[e] == wait_qid_r[e] && !catch_off;
    end
  end

  assign o_catch_hit = deq_hit & {NUM_ECLASS{i_evt_deq.backlog}};
  assign o_cand_valid = cand_valid_r;
  assign o_cand_qid = cand_qid_r;
  assign o_cand_bytes = cand_bytes_r;
  assign o_cache_deficit = cache_def_r;
  assign o_live = cand_valid_r | wait_valid_r | ~idle_r | visiting_r;
  assign o_empty = empty_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      busy_r <= '0;
      newest_deq_r <= '0;
      known_r <= '0;
      cover_r <= '0;
      owed_r <= '0;
      cand_valid_r <= '0;
      wait_valid_r <= '0;
      idle_r <= '0;
      dirty_r <= '1;
      visiting_r <= '0;
      above_r <= '1;
      v1_valid_r <= 1'b0;
      v2_valid_r <= 1'b0;
      evt_enq_d1_r <= 1'b0;
      evt_deq_d1_r <= 1'b0;
      strict_backlog_r <= 1'b0;
      cache_valid_r <= '0;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        pointer_r[e]   <= '0;
        cache_qid_r[e] <= '0;
        cache_def_r[e] <= '0;
      end
    end else begin
      backlog_r <= backlog_nxt;
      busy_r <= busy_nxt;
      newest_deq_r <= newest_deq_nxt;
      known_r <= known_nxt;
      cover_r <= cover_nxt;
      owed_r <= owed_nxt;
      cand_valid_r <= cand_valid_nxt;
      wait_valid_r <= wait_valid_nxt;
      idle_r <= idle_nxt;
      dirty_r <= dirty_nxt;
      visiting_r <= visiting_nxt;
      if (v0_valid) begin
        above_r <= rr_above(grant);
      end
      v1_valid_r <= v0_valid && !i_commit;
      v2_valid_r <= v1_valid_r && !i_commit && !map_restart_r;
      evt_enq_d1_r <= i_evt_enq_valid;
      evt_deq_d1_r <= i_evt_deq_valid;
      strict_backlog_r <= |(backlog_nxt & strict_nxt);
      pointer_r <= pointer_nxt;
      cache_valid_r <= cache_valid_nxt;
      cache_qid_r <= cache_qid_nxt;
      cache_def_r <= cache_def_nxt;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    strict_r <= strict_nxt;
    big_r <= big_nxt;
    cand_qid_r <= cand_qid_nxt;
    cand_bytes_r <= cand_bytes_nxt;
    cand_strict_r <= cand_strict_nxt;
    cache_quantum_r <= cache_quantum_nxt;
    wait_qid_r <= wait_qid_nxt;
    v1_class_r <= v0_class;
    v1_slow_r <= v0_slow;
    v1_weighted_r <= v0_weighted;
    v1_pointer_r <= v0_from + 1'b1;
    v2_class_r <= v1_class_r;
    v2_kind_r <= v1_kind;
    v2_qid_r <= v1_qid;
    v2_pointer_r <= v1_pointer_r;
    v2_weighted_r <= v1_weighted_r;
    evt_enq_d1_data_r <= i_evt_enq;
    evt_deq_d1_data_r <= i_evt_deq;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      base_r[e]  <= i_eclass_cfg[e].qbase;
      count_r[e] <= i_eclass_cfg[e].qcount;
    end
  end

`ifndef SYNTHESIS
  logic v1_any_r;

  always_ff @(posedge i_clk) begin
    v1_any_r <= |v0_eligible;
  end

  a_one_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant) && (v0_valid == |grant))
  else $error("sht_sched_queue: visit grant is not one class");

  a_found_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v1_valid_r && v1_kind == VISIT_NONE |-> !v1_any_r)
  else $error("sht_sched_queue: class %0d has queues but the visit found none", v1_class_r);

  a_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v2_valid_r && v2_kind_r inside {VISIT_COVER, VISIT_ROUND} |-> (v2_passed & owed_r) == '0)
  else $error("sht_sched_queue: queue passed over twice without a visit");

  a_fast_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v2_valid_r && v2_kind_r == VISIT_COVER |-> v2_covers)
  else
    $error(
        "sht_sched_queue: queue %0d chosen as covering with %0d bytes of deficit for %0d",
        v2_qid_r,
        v2_deficit,
        v2_bytes
    );

  a_round_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v2_valid_r && v2_kind_r == VISIT_ROUND |-> !v2_covers && v2_failed >= DEFICIT_W'(v2_bytes))
  else $error("sht_sched_queue: queue %0d has no exact one-round result", v2_qid_r);

  a_launch_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> cand_valid_r[i_launch_class] && cand_qid_r[i_launch_class] == i_launch_qid)
  else
    $error(
        "sht_sched_queue: launch of queue %0d is not the candidate of class %0d",
        i_launch_qid,
        i_launch_class
    );

  a_launch_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> backlog_r[i_launch_qid] && !busy_r[i_launch_qid])
  else $error("sht_sched_queue: launch of queue %0d without a known head", i_launch_qid);

  a_weighted_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid && !cand_strict_r[i_launch_class]
      |-> cache_qid_r[i_launch_class] == i_launch_qid
      && cache_def_r[i_launch_class] >= DEFICIT_W'(i_launch_bytes))
  else
    $error(
        "sht_sched_queue: weighted launch of queue %0d not covered by its deficit", i_launch_qid
    );

  a_deq_event_after_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_deq_valid |-> busy_r[i_evt_deq.qid])
  else $error("sht_sched_queue: deq event for queue %0d that was not launched", i_evt_deq.qid);

  a_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(deq_hit))
  else $error("sht_sched_queue: deq event matches two classes");

  a_catch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_catch_valid |-> o_catch_ready[i_catch_class] && o_catch_hit[i_catch_class])
  else $error("sht_sched_queue: catch for class %0d that is not waiting", i_catch_class);

  a_one_def_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_reset_r |-> !v2_valid_r)
  else $error("sht_sched_queue: visit during the reset sweep");
`endif

endmodule
