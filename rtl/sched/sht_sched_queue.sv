module sht_sched_queue
  import sht_pkg::*;
  import sht_sched_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = sht_pkg::NUM_QUEUES
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  eclass_cfg_t                  i_eclass_cfg   [NUM_ECLASS],
    input  logic                         i_commit,
    input  logic                         i_mode_valid,
    input  qid_t                         i_mode_qid,
    input  qcfg_t                        i_mode,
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

  localparam int unsigned QUEUE_W = $clog2(QUEUE_COUNT);

  typedef logic [NUM_ECLASS-1:0] class_set_t;
  typedef logic [QUEUE_COUNT-1:0] queue_set_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [ECLASS_W:0] inflight_t;

  // queue numbers of the inputs, within the per-queue state
  queue_t mode_queue;
  queue_t enq_queue;
  queue_t deq_queue;
  queue_t launch_queue;
  queue_t enq_d1_queue;
  queue_t deq_d1_queue;

  // per-queue modes, flipped at the commit
  queue_set_t strict_r;
  queue_set_t strict_nxt;
  queue_set_t big_r;

  sht_sched_mode #(
      .QUEUE_COUNT(QUEUE_COUNT)
  ) u_mode (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write_valid  (i_mode_valid),
      .i_write_qid    (mode_queue),
      .i_write_strict (i_mode.strict),
      .i_write_quantum(i_mode.quantum),
      .i_commit       (i_commit),
      .o_strict       (strict_r),
      .o_strict_next  (strict_nxt),
      .o_big          (big_r)
  );

  // per-queue state
  queue_set_t backlog_r;
  queue_set_t busy_r;
  queue_set_t newest_deq_r;
  queue_set_t known_r;
  queue_set_t cover_r;
  queue_set_t owed_r;
  queue_set_t backlog_nxt;
  queue_set_t busy_nxt;
  queue_set_t newest_deq_nxt;
  queue_set_t known_nxt;
  queue_set_t cover_nxt;
  queue_set_t owed_nxt;
  queue_set_t backlog_cur;
  queue_set_t busy_cur;
  queue_set_t newest_deq_cur;
  queue_set_t known_cur;
  queue_set_t cover_cur;
  queue_set_t owed_cur;
  logic deq_d1_hit_r;
  logic deq_d1_covers_r;
  logic commit_d1_r;

  // per-class state
  class_set_t cand_valid_r;
  class_set_t cand_valid_nxt;
  queue_t cand_qid_r[NUM_ECLASS];
  queue_t cand_qid_nxt[NUM_ECLASS];
  pkt_bytes_t cand_bytes_r[NUM_ECLASS];
  pkt_bytes_t cand_bytes_nxt[NUM_ECLASS];
  class_set_t cand_strict_r;
  class_set_t cand_strict_nxt;
  queue_t pointer_r[NUM_ECLASS];
  queue_t pointer_nxt[NUM_ECLASS];
  class_set_t cache_valid_r;
  class_set_t cache_valid_nxt;
  queue_t cache_qid_r[NUM_ECLASS];
  queue_t cache_qid_nxt[NUM_ECLASS];
  deficit_t cache_def_r[NUM_ECLASS];
  deficit_t cache_def_nxt[NUM_ECLASS];
  qbytes_t cache_quantum_r[NUM_ECLASS];
  qbytes_t cache_quantum_nxt[NUM_ECLASS];
  class_set_t wait_valid_r;
  class_set_t wait_valid_nxt;
  queue_t wait_qid_r[NUM_ECLASS];
  queue_t wait_qid_nxt[NUM_ECLASS];
  class_set_t idle_r;
  class_set_t idle_nxt;
  class_set_t dirty_r;
  class_set_t dirty_nxt;
  class_set_t visiting_r;
  class_set_t visiting_nxt;
  class_set_t current_r;
  class_set_t current_nxt;
  class_set_t empty_nxt;
  qid_t base_r[NUM_ECLASS];
  logic [QID_W:0] count_r[NUM_ECLASS];
  logic [QID_W:0] limit_r[NUM_ECLASS];
  logic enq_mapped;
  eclass_t enq_class;
  logic deq_mapped;
  eclass_t deq_class;

  // deficit clear after reset, and the visit hold after a commit
  logic clearing_r;
  queue_t clear_qid_r;
  logic hold_r;
  logic hold_nxt;
  inflight_t inflight_r;
  inflight_t inflight_nxt;
  logic stop_r;
  logic stop_nxt;

  // visit pipeline
  class_set_t request;
  logic v0_valid;
  eclass_t v0_class;
  logic v1_valid_r;
  eclass_t v1_class_r;
  queue_set_t v1_weighted_r;
  queue_t v1_pointer_r;
  logic v1_seen;
  visit_e v1_kind;
  queue_t v1_qid;

  logic v2_valid_r;
  eclass_t v2_class_r;
  visit_e v2_kind_r;
  queue_t v2_qid_r;
  queue_t v2_pointer_r;
  queue_set_t v2_weighted_r;
  pkt_bytes_t enq_bytes_rd;
  pkt_bytes_t deq_bytes_rd;
  deficit_t deficit_rd;
  logic [QUANTUM_W-1:0] quantum_rd;
  pkt_bytes_t v2_bytes;
  qbytes_t v2_quantum;
  logic v2_cached;
  logic v2_cache_valid;
  queue_t v2_cache_qid;
  deficit_t v2_cache_def;
  qbytes_t v2_cache_quantum;
  deficit_t v2_deficit;
  deficit_t v2_failed;
  class_set_t v2_held;
  deficit_t v2_held_def;
  logic v2_write_now;
  logic v2_write_then;
  logic v2_known_def;
  deficit_t v2_known_value;
  logic v2_covers;
  queue_set_t v2_passed;
  logic cache_passed;
  logic v1_cache_passed;
  logic cache_passed_r;
  deficit_t v2_cache_def_paid;

  logic def_we;
  queue_t def_waddr;
  deficit_t def_wdata;
  logic def_we_r;
  queue_t def_waddr_r;
  deficit_t def_wdata_r;
  logic def_we_d_r;
  queue_t def_waddr_d_r;
  deficit_t def_wdata_d_r;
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
  logic mode_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // the scheduler reads the head bytes only; other units use the rest of the event and the table
  assign h_cells_unused = ^{evt_enq_d1_data_r.h_cells, evt_deq_d1_data_r.h_cells,
                            evt_enq_d1_data_r.backlog, evt_deq_d1_data_r.backlog};
  assign qcfg_unused = ^{i_qcfg.min_cells, i_qcfg.limit_cells, i_qcfg.alpha, i_qcfg.wred_profile,
                         i_qcfg.wred_en, i_qcfg.spill_en, i_qcfg.spill_th, i_qcfg.spill_exit,
                         i_qcfg.refill_target, i_qcfg.dram_weight, i_qcfg.strict};
  assign mode_unused = ^{i_mode.min_cells, i_mode.limit_cells, i_mode.alpha, i_mode.wred_profile,
                         i_mode.wred_en, i_mode.spill_en, i_mode.spill_th, i_mode.spill_exit,
                         i_mode.refill_target, i_mode.dram_weight};

  function automatic logic passed_over(queue_t queue, visit_e kind, queue_t pointer,
                                       queue_t chosen);
    if (kind == VISIT_ROUND) begin
      return queue != chosen;
    end
    if (pointer <= chosen) begin
      return queue >= pointer && queue < chosen;
    end
    return queue >= pointer || queue < chosen;
  endfunction

  // head bytes, one table per event source, newest_deq_r picks the live copy
  sht_ram_1r1w #(
      .DEPTH(QUEUE_COUNT),
      .WIDTH(PKT_BYTES_W)
  ) u_enq_bytes (
      .i_clk  (i_clk),
      .i_re   (v1_seen),
      .i_raddr(v1_qid),
      .o_rdata(enq_bytes_rd),
      .i_we   (i_evt_enq_valid),
      .i_waddr(enq_queue),
      .i_wdata(i_evt_enq.head_bytes)
  );

  sht_ram_1r1w #(
      .DEPTH(QUEUE_COUNT),
      .WIDTH(PKT_BYTES_W)
  ) u_deq_bytes (
      .i_clk  (i_clk),
      .i_re   (v1_seen),
      .i_raddr(v1_qid),
      .o_rdata(deq_bytes_rd),
      .i_we   (i_evt_deq_valid),
      .i_waddr(deq_queue),
      .i_wdata(i_evt_deq.head_bytes)
  );

  // deficits of the queues that are not held in a class cache
  sht_ram_1r1w #(
      .DEPTH(QUEUE_COUNT),
      .WIDTH(DEFICIT_W)
  ) u_deficit (
      .i_clk  (i_clk),
      .i_re   (v1_seen),
      .i_raddr(v1_qid),
      .o_rdata(deficit_rd),
      .i_we   (def_we_r),
      .i_waddr(def_waddr_r),
      .i_wdata(def_wdata_r)
  );

  // The deficit write is registered, off the path from the RAM read through the visit's compare.
  // After a commit a slot can hold a queue of another class's range and be written back while
  // that class reads the queue, so the last two writes are kept for the visit's last stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      def_we_r   <= 1'b0;
      def_we_d_r <= 1'b0;
    end else begin
      def_we_r   <= def_we;
      def_we_d_r <= def_we_r;
    end
  end

  always_ff @(posedge i_clk) begin
    def_waddr_r   <= def_waddr;
    def_wdata_r   <= def_wdata;
    def_waddr_d_r <= def_waddr_r;
    def_wdata_d_r <= def_wdata_r;
  end

  assign mode_queue      = i_mode_qid[QUEUE_W-1:0];
  assign enq_queue       = i_evt_enq.qid[QUEUE_W-1:0];
  assign deq_queue       = i_evt_deq.qid[QUEUE_W-1:0];
  assign launch_queue    = i_launch_qid[QUEUE_W-1:0];
  assign enq_d1_queue    = evt_enq_d1_data_r.qid[QUEUE_W-1:0];
  assign deq_d1_queue    = evt_deq_d1_data_r.qid[QUEUE_W-1:0];

  // quanta come from the active table through the scheduler's read port
  assign o_qcfg_rd_valid = v1_seen;
  assign o_qcfg_rd_qid   = qid_t'(v1_qid);
  assign quantum_rd      = i_qcfg.quantum;

  // the deficit RAM is not reset, so it is cleared before the first visit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r  <= 1'b1;
      clear_qid_r <= '0;
    end else if (clearing_r) begin
      clear_qid_r <= clear_qid_r + 1'b1;
      if (clear_qid_r == queue_t'(QUEUE_COUNT - 1)) begin
        clearing_r <= 1'b0;
      end
    end
  end

  // After a commit no visit starts until every queue launched before it has its dequeue event,
  // so that no selection passes over a queue whose next packet is not yet known. Every launch
  // has exactly one dequeue event, so a count of launches in flight stands in for an OR of the
  // 1,024 busy bits, which would sit beside the visit's own reads of them. No launch can start
  // in the hold, so the count only falls.
  assign inflight_nxt = inflight_r + inflight_t'(i_launch_valid) - inflight_t'(i_evt_deq_valid);
  assign hold_nxt = i_commit || (hold_r && inflight_r != '0);
  assign stop_nxt = (clearing_r && clear_qid_r != queue_t'(QUEUE_COUNT - 1)) || hold_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      inflight_r <= '0;
      stop_r <= 1'b1;
    end else begin
      hold_r <= hold_nxt;
      inflight_r <= inflight_nxt;
      stop_r <= stop_nxt;
    end
  end

  // class of an event's queue, from the active ranges
  always_comb begin
    enq_mapped = 1'b0;
    enq_class  = '0;
    deq_mapped = 1'b0;
    deq_class  = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if ((QID_W + 1)'(enq_queue) >= (QID_W + 1)'(base_r[e])
          && (QID_W + 1)'(enq_queue) < limit_r[e]) begin
        enq_mapped = 1'b1;
        enq_class  = enq_class | eclass_t'(e);
      end
      if ((QID_W + 1)'(deq_queue) >= (QID_W + 1)'(base_r[e])
          && (QID_W + 1)'(deq_queue) < limit_r[e]) begin
        deq_mapped = 1'b1;
        deq_class  = deq_class | eclass_t'(e);
      end
    end
  end

  // Visit requests: classes with neither a candidate nor a launch in flight, that may have work.
  // A visit started in the cycle of a commit is dropped in the visit pipeline and by the commit's
  // own clear of visiting_r, so the commit is kept off the request and its search path. The clear
  // and the commit hold likewise only drop the visit's start, which keeps stop_r off the search.
  always_comb begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      request[e] = !cand_valid_r[e] && !wait_valid_r[e] && !idle_r[e] && !visiting_r[e];
    end
  end

  sht_sched_visit #(
      .QUEUE_COUNT(QUEUE_COUNT)
  ) u_visit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (request),
      .i_commit     (i_commit),
      .i_stop       (stop_r),
      .i_pointer    (pointer_r),
      .i_base       (base_r),
      .i_limit      (limit_r),
      .i_backlog    (backlog_cur),
      .i_busy       (busy_cur),
      .i_strict     (strict_r),
      .i_cover      (cover_cur),
      .i_big        (big_r),
      .i_known      (known_cur),
      .o_start      (v0_valid),
      .o_start_class(v0_class),
      .o_valid      (v1_valid_r),
      .o_class      (v1_class_r),
      .o_kind       (v1_kind),
      .o_qid        (v1_qid),
      .o_seen       (v1_seen),
      .o_weighted   (v1_weighted_r),
      .o_pointer    (v1_pointer_r)
  );

  // V1 part of the cached queue's passed flag
  always_comb begin
    queue_t slot_queue;
    slot_queue = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (v1_class_r == eclass_t'(e)) begin
        slot_queue = cache_qid_r[e];
      end
    end
    v1_cache_passed = v1_weighted_r[slot_queue] &&
        passed_over(slot_queue, v1_kind, v1_pointer_r, v1_qid);
  end

  // visit stage 2: head bytes with bypass of the last two cycles of events, and the deficit
  always_comb begin
    v2_bytes = newest_deq_cur[v2_qid_r] ? deq_bytes_rd : enq_bytes_rd;
    if (evt_enq_d1_r && enq_d1_queue == v2_qid_r) begin
      v2_bytes = evt_enq_d1_data_r.head_bytes;
    end
    if (evt_deq_d1_r && deq_d1_queue == v2_qid_r) begin
      v2_bytes = evt_deq_d1_data_r.head_bytes;
    end
    if (i_evt_enq_valid && enq_queue == v2_qid_r) begin
      v2_bytes = i_evt_enq.head_bytes;
    end
    if (i_evt_deq_valid && deq_queue == v2_qid_r) begin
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
    v2_cached   = v2_cache_valid && v2_cache_qid == v2_qid_r;

    // The deficit is taken from whichever slot holds the queue, its own class's or, after a
    // commit moved the queue, another's; else from a write the RAM read missed; else the RAM.
    // All of it comes from flops, so the RAM read still meets a single select.
    v2_held_def = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      v2_held[e] = cache_valid_r[e] && cache_qid_r[e] == v2_qid_r;
      if (v2_held[e]) begin
        v2_held_def = v2_held_def | cache_def_r[e];
      end
    end
    v2_write_now   = def_we_r && def_waddr_r == v2_qid_r;
    v2_write_then  = def_we_d_r && def_waddr_d_r == v2_qid_r;
    v2_known_def   = v2_held != '0 || v2_write_now || v2_write_then;
    v2_known_value = v2_write_now ? def_wdata_r : def_wdata_d_r;
    if (v2_held != '0) begin
      v2_known_value = v2_held_def;
    end
    v2_deficit = deficit_rd + (owed_cur[v2_qid_r] ? DEFICIT_W'(v2_quantum) : '0);
    if (v2_known_def) begin
      v2_deficit = v2_known_value;
    end
    v2_failed = v2_deficit + DEFICIT_W'(v2_quantum);
    v2_covers = v2_deficit >= DEFICIT_W'(v2_bytes);

    // queues passed over by a one-step search: from the pointer up to the chosen queue, or all
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      v2_passed[q] = v2_weighted_r[q] &&
          passed_over(queue_t'(q), v2_kind_r, v2_pointer_r, v2_qid_r);
    end

    // The cached queue's bit is formed on its own and not picked from v2_passed, which would put
    // the compares of every queue ahead of the deficit write. Its search terms are formed in V1,
    // where the class's slot already holds the same queue, because only the class's own visit
    // moves it. The slot's valid flag can still be cleared in between, so it is read here.
    cache_passed = v2_cache_valid && cache_passed_r;
    v2_cache_def_paid = v2_cache_def + DEFICIT_W'(v2_cache_quantum);
  end

  // The dequeue event's writes to the per-queue bitmaps are made a cycle late from its register,
  // so that its queue is decoded from a flop. Every reader takes the bitmaps with that write
  // applied. A write that lands in the cycle after a commit sets no known flag, because the
  // STRICT value it was formed for may have changed, and its queue then takes the slow path.
  always_comb begin
    backlog_cur = backlog_r;
    busy_cur = busy_r;
    newest_deq_cur = newest_deq_r;
    known_cur = known_r;
    cover_cur = cover_r;
    owed_cur = owed_r;
    if (evt_deq_d1_r) begin
      backlog_cur[deq_d1_queue] = evt_deq_d1_data_r.backlog;
      newest_deq_cur[deq_d1_queue] = 1'b1;
      busy_cur[deq_d1_queue] = 1'b0;
      if (!evt_deq_d1_data_r.backlog) begin
        cover_cur[deq_d1_queue] = 1'b0;
        owed_cur[deq_d1_queue]  = 1'b0;
      end
      if (deq_d1_hit_r) begin
        cover_cur[deq_d1_queue] = deq_d1_covers_r;
        known_cur[deq_d1_queue] = !strict_r[deq_d1_queue] && !commit_d1_r;
      end
    end
  end

  // per-queue bitmaps, the deficit RAM write and per-class state
  always_comb begin
    backlog_nxt = backlog_cur;
    busy_nxt = busy_cur;
    newest_deq_nxt = newest_deq_cur;
    known_nxt = known_cur;
    cover_nxt = cover_cur;
    owed_nxt = owed_cur;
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
    current_nxt = current_r;
    empty_nxt = '0;
    def_we = 1'b0;
    def_waddr = '0;
    def_wdata = '0;

    // deficit clear after reset
    if (clearing_r) begin
      def_we = 1'b1;
      def_waddr = clear_qid_r;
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
      wait_qid_nxt[i_launch_class] = launch_queue;
      busy_nxt[launch_queue] = 1'b1;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        if (i_launch_class == eclass_t'(e) && !cand_strict_r[e] && cache_valid_r[e]
            && cache_qid_r[e] == launch_queue) begin
          cache_def_nxt[e] = cache_def_r[e] - DEFICIT_W'(i_launch_bytes);
        end
      end
    end

    // events
    if (i_evt_enq_valid) begin
      backlog_nxt[enq_queue] = i_evt_enq.backlog;
      newest_deq_nxt[enq_queue] = 1'b0;
      if (i_evt_enq.backlog) begin
        cover_nxt[enq_queue] = 1'b0;
        owed_nxt[enq_queue]  = 1'b0;
        if (enq_mapped) begin
          dirty_nxt[enq_class] = 1'b1;
          idle_nxt[enq_class]  = 1'b0;
        end
      end
    end
    if (i_evt_deq_valid) begin
      if (i_evt_deq.backlog && deq_mapped) begin
        // after a commit the queue may have moved to a class that is not waiting for it
        dirty_nxt[deq_class] = 1'b1;
        idle_nxt[deq_class]  = 1'b0;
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

          // a slot of another class gives up the queue, whose deficit moves here or to the RAM
          for (int e = 0; e < NUM_ECLASS; e++) begin
            if (v2_held[e] && v2_class_r != eclass_t'(e)) begin
              cache_valid_nxt[e] = 1'b0;
            end
          end

          // the slot that keeps its queue takes the quantum of the active table
          if (v2_covers || v2_cached) begin
            cache_quantum_nxt[v2_class_r] = v2_quantum;
            current_nxt[v2_class_r] = 1'b1;
          end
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
          for (int q = 0; q < QUEUE_COUNT; q++) begin
            if (v2_passed[q]) begin
              cover_nxt[q] = 1'b1;
              if (!v2_cache_valid || queue_t'(q) != v2_cache_qid) begin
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
          cache_quantum_nxt[v2_class_r] = v2_quantum;
          current_nxt[v2_class_r] = 1'b1;
          if (v2_cached) begin
            cache_def_nxt[v2_class_r] = (v2_kind_r == VISIT_ROUND) ? v2_failed : v2_deficit;
          end else begin
            def_we = v2_cache_valid;
            def_waddr = v2_cache_qid;
            def_wdata = cache_passed ? v2_cache_def_paid : v2_cache_def;
            cache_valid_nxt[v2_class_r] = 1'b1;
            cache_qid_nxt[v2_class_r] = v2_qid_r;
            cache_def_nxt[v2_class_r] = (v2_kind_r == VISIT_ROUND) ? v2_failed : v2_deficit;
          end
        end
      endcase
    end

    // Commit: candidates go, ranges that moved restart their pointer. Every queue takes the slow
    // path at its next visit, because its slot may now belong to another class and its quantum
    // and STRICT bit may have changed, and no slot is current until a visit rewrites it.
    if (i_commit) begin
      cand_valid_nxt = '0;
      idle_nxt = '0;
      dirty_nxt = '1;
      known_nxt = '0;
      current_nxt = '0;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        if (i_eclass_cfg[e].qbase != base_r[e] || i_eclass_cfg[e].qcount != count_r[e]) begin
          pointer_nxt[e] = i_eclass_cfg[e].qbase[QUEUE_W-1:0];
        end
      end
    end
    if (i_commit) begin
      visiting_nxt = '0;
    end
  end

  // class waiting for this event, and whether its cached deficit covers the new head
  always_comb begin
    hit_covers = 1'b0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      deq_hit[e]   = i_evt_deq_valid && wait_valid_r[e] && wait_qid_r[e] == deq_queue;
      cache_hit[e] = cache_valid_r[e] && cache_qid_r[e] == deq_queue;
      if (deq_hit[e] && cache_hit[e] && cache_def_r[e] >= DEFICIT_W'(i_evt_deq.head_bytes)) begin
        hit_covers = 1'b1;
      end
    end
  end

  // A launched queue that stays at the pointer and still covers its next packet is the class's
  // next candidate, so it can be taken straight from its event. Strict queues anywhere turn
  // this off, because the class would have to look for them first. Like a search, the catch
  // sees enqueue events from the next cycle on. A slot not rewritten since the last commit may
  // hold a queue outside the range, so it is not caught from.
  always_comb begin
    catch_off = strict_backlog_r || clearing_r;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      o_catch_ready[e] = wait_valid_r[e] && !cand_strict_r[e] && pointer_r[e] == wait_qid_r[e]
          && cache_valid_r[e] && current_r[e] && cache_qid_r[e] == wait_qid_r[e] && !catch_off;
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      o_cand_qid[e] = qid_t'(cand_qid_r[e]);
    end
  end

  assign o_catch_hit = deq_hit & {NUM_ECLASS{i_evt_deq.backlog}};
  assign o_cand_valid = cand_valid_r;
  assign o_cand_bytes = cand_bytes_r;
  assign o_cache_deficit = cache_def_r;
  assign o_live = cand_valid_r | wait_valid_r | ~idle_r | visiting_r;
  assign o_empty = empty_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
      busy_r <= '0;
      newest_deq_r <= '0;
      known_r <= '1;
      cover_r <= '0;
      owed_r <= '0;
      cand_valid_r <= '0;
      wait_valid_r <= '0;
      idle_r <= '0;
      dirty_r <= '1;
      visiting_r <= '0;
      current_r <= '0;
      v2_valid_r <= 1'b0;
      evt_enq_d1_r <= 1'b0;
      evt_deq_d1_r <= 1'b0;
      deq_d1_hit_r <= 1'b0;
      commit_d1_r <= 1'b0;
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
      current_r <= current_nxt;
      v2_valid_r <= v1_valid_r && !i_commit;
      evt_enq_d1_r <= i_evt_enq_valid;
      evt_deq_d1_r <= i_evt_deq_valid;
      deq_d1_hit_r <= (deq_hit & cache_hit & current_r) != '0 && i_evt_deq.backlog;
      commit_d1_r <= i_commit;
      strict_backlog_r <= |(backlog_nxt & strict_nxt);
      pointer_r <= pointer_nxt;
      cache_valid_r <= cache_valid_nxt;
      cache_qid_r <= cache_qid_nxt;
      cache_def_r <= cache_def_nxt;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    cand_qid_r <= cand_qid_nxt;
    cand_bytes_r <= cand_bytes_nxt;
    cand_strict_r <= cand_strict_nxt;
    cache_quantum_r <= cache_quantum_nxt;
    wait_qid_r <= wait_qid_nxt;
    v2_class_r <= v1_class_r;
    v2_kind_r <= v1_kind;
    v2_qid_r <= v1_qid;
    v2_pointer_r <= v1_pointer_r;
    v2_weighted_r <= v1_weighted_r;
    cache_passed_r <= v1_cache_passed;
    evt_enq_d1_data_r <= i_evt_enq;
    evt_deq_d1_data_r <= i_evt_deq;
    deq_d1_covers_r <= hit_covers;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      base_r[e]  <= i_eclass_cfg[e].qbase;
      count_r[e] <= i_eclass_cfg[e].qcount;
      limit_r[e] <= (QID_W + 1)'(i_eclass_cfg[e].qbase) + i_eclass_cfg[e].qcount;
    end
  end

`ifndef SYNTHESIS
  a_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v2_valid_r && v2_kind_r inside {VISIT_COVER, VISIT_ROUND} |-> (v2_passed & owed_cur) == '0)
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
      i_launch_valid |-> cand_valid_r[i_launch_class] && cand_qid_r[i_launch_class] == launch_queue)
  else
    $error(
        "sht_sched_queue: launch of queue %0d is not the candidate of class %0d",
        i_launch_qid,
        i_launch_class
    );

  a_launch_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> backlog_cur[launch_queue] && !busy_cur[launch_queue])
  else $error("sht_sched_queue: launch of queue %0d without a known head", i_launch_qid);

  a_weighted_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid && !cand_strict_r[i_launch_class]
      |-> cache_qid_r[i_launch_class] == launch_queue
      && cache_def_r[i_launch_class] >= DEFICIT_W'(i_launch_bytes))
  else
    $error(
        "sht_sched_queue: weighted launch of queue %0d not covered by its deficit", i_launch_qid
    );

  a_deq_event_after_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_deq_valid |-> busy_cur[deq_queue])
  else $error("sht_sched_queue: deq event for queue %0d that was not launched", i_evt_deq.qid);

  a_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(deq_hit))
  else $error("sht_sched_queue: deq event matches two classes");

  a_catch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_catch_valid |-> o_catch_ready[i_catch_class] && o_catch_hit[i_catch_class])
  else $error("sht_sched_queue: catch for class %0d that is not waiting", i_catch_class);

  a_one_def_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> !v2_valid_r)
  else $error("sht_sched_queue: visit during the deficit clear");

  // one deficit per queue: in at most one slot, a held queue owes no quantum, a slot outside
  // its class's range is not trusted by the one-step search, and the RAM is written only for a
  // queue no slot holds
  logic slots_apart;
  logic slots_home;
  logic fast_local;
  logic write_free;

  always_comb begin
    slots_apart = 1'b1;
    slots_home  = 1'b1;
    fast_local  = 1'b1;
    write_free  = 1'b1;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      for (int f = e + 1; f < NUM_ECLASS; f++) begin
        if (cache_valid_r[e] && cache_valid_r[f] && cache_qid_r[e] == cache_qid_r[f]) begin
          slots_apart = 1'b0;
        end
      end
      if (cache_valid_r[e]) begin
        if (owed_cur[cache_qid_r[e]]) begin
          slots_home = 1'b0;
        end
        if (((QID_W + 1)'(cache_qid_r[e]) < (QID_W + 1)'(base_r[e])
            || (QID_W + 1)'(cache_qid_r[e]) >= limit_r[e]) && known_cur[cache_qid_r[e]]) begin
          slots_home = 1'b0;
        end
        if (v2_valid_r && v2_kind_r inside {VISIT_COVER, VISIT_ROUND} && v2_class_r != eclass_t'(e)
            && (v2_held[e] || v2_passed[cache_qid_r[e]])) begin
          fast_local = 1'b0;
        end
        if (def_we_r && cache_qid_r[e] == def_waddr_r) begin
          write_free = 1'b0;
        end
      end
    end
  end

  a_one_slot_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_apart)
  else $error("sht_sched_queue: two slots hold the deficit of one queue");

  a_slot_home :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_home)
  else $error("sht_sched_queue: a slot's queue owes a quantum or is known outside its range");

  a_fast_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fast_local)
  else
    $error("sht_sched_queue: one-step search of class %0d meets another class's slot", v2_class_r);

  a_def_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_free)
  else $error("sht_sched_queue: deficit of queue %0d written while a slot holds it", def_waddr_r);

  a_known_def_unowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v2_valid_r && v2_kind_r inside {VISIT_SLOW, VISIT_COVER, VISIT_ROUND} && v2_known_def
      |-> !owed_cur[v2_qid_r])
  else $error("sht_sched_queue: queue %0d owes a quantum beside a held deficit", v2_qid_r);

  a_cache_passed_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v2_valid_r && v2_cache_valid |-> cache_passed == (v2_weighted_r[v2_cache_qid]
      && passed_over(
      v2_cache_qid, v2_kind_r, v2_pointer_r, v2_qid_r
  )))
  else $error("sht_sched_queue: passed flag of class %0d's slot formed in V1 differs", v2_class_r);

  a_inflight_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) == $countones(busy_cur))
  else
    $error(
        "sht_sched_queue: %0d launches in flight, %0d queues busy", inflight_r, $countones(busy_cur)
    );

  a_hold_no_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !i_launch_valid)
  else $error("sht_sched_queue: launch while visits wait after a commit");
`endif

endmodule
