module tb_dram_arb;
  import sht_pkg::*;

  localparam int unsigned REFILL_COST = 1;
  localparam int unsigned SPILL_COST = 4;
  localparam longint unsigned SPILL_BASE = 64'h10_0000_0000;
  localparam longint unsigned REFILL_BASE = 64'h20_0000_0000;
  localparam longint unsigned RING_W_BASE = 64'h30_0000_0000;
  localparam longint unsigned RING_R_BASE = 64'h40_0000_0000;
  localparam int unsigned TIMEOUT = 5000;
  localparam int unsigned READ_IDS = int'(AXI_RING_ID) + 1;

  logic clk;
  logic rst_n;
  logic init_done;
  logic commit;
  logic qcfg_rd_valid;
  qid_t qcfg_rd_qid;
  qcfg_t qcfg;
  logic [NUM_QUEUES-1:0] rf_work;
  logic [NUM_QUEUES-1:0] sp_work;
  logic rf_grant_valid;
  qid_t rf_grant_qid;
  logic rf_result_valid;
  logic rf_result_used;
  logic sp_grant_valid;
  qid_t sp_grant_qid;
  logic sp_result_valid;
  logic sp_result_used;
  logic sp_aw_valid;
  logic sp_aw_ready;
  logic [AXI_ID_W-1:0] sp_aw_id;
  logic [AXI_ADDR_W-1:0] sp_aw_addr;
  logic sp_w_valid;
  logic sp_w_ready;
  logic [AXI_DATA_W-1:0] sp_w_data;
  logic sp_w_last;
  logic sp_b_valid;
  logic [AXI_ID_W-1:0] sp_b_id;
  logic [1:0] sp_b_resp;
  logic rf_ar_valid;
  logic rf_ar_ready;
  logic [AXI_ID_W-1:0] rf_ar_id;
  logic [AXI_ADDR_W-1:0] rf_ar_addr;
  logic [MAX_READ_TAGS-1:0] rf_ar_cancel;
  logic rf_ar_drop_valid;
  rd_tag_t rf_ar_drop_id;
  logic rf_r_valid;
  logic rf_r_ready;
  logic [AXI_ID_W-1:0] rf_r_id;
  logic [AXI_DATA_W-1:0] rf_r_data;
  logic [1:0] rf_r_resp;
  logic rf_r_last;
  logic bk_aw_valid;
  logic bk_aw_ready;
  logic [AXI_ADDR_W-1:0] bk_aw_addr;
  logic bk_w_valid;
  logic bk_w_ready;
  logic [AXI_DATA_W-1:0] bk_w_data;
  logic bk_w_last;
  logic bk_b_valid;
  logic [1:0] bk_b_resp;
  logic bk_ar_valid;
  logic bk_ar_ready;
  logic [AXI_ADDR_W-1:0] bk_ar_addr;
  logic bk_r_valid;
  logic [AXI_DATA_W-1:0] bk_r_data;
  logic [1:0] bk_r_resp;
  logic bk_r_last;
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sht_dram_arb u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init_done      (init_done),
      .i_commit         (commit),
      .o_qcfg_rd_valid  (qcfg_rd_valid),
      .o_qcfg_rd_qid    (qcfg_rd_qid),
      .i_qcfg           (qcfg),
      .i_rf_work        (rf_work),
      .i_sp_work        (sp_work),
      .i_rf_pend        (rf_work),
      .i_sp_pend        (sp_work),
      .o_rf_grant_valid (rf_grant_valid),
      .o_rf_grant_qid   (rf_grant_qid),
      .i_rf_result_valid(rf_result_valid),
      .i_rf_result_used (rf_result_used),
      .o_sp_grant_valid (sp_grant_valid),
      .o_sp_grant_qid   (sp_grant_qid),
      .i_sp_result_valid(sp_result_valid),
      .i_sp_result_used (sp_result_used),
      .i_sp_aw_valid    (sp_aw_valid),
      .o_sp_aw_ready    (sp_aw_ready),
      .i_sp_aw_id       (sp_aw_id),
      .i_sp_aw_addr     (sp_aw_addr),
      .i_sp_w_valid     (sp_w_valid),
      .o_sp_w_ready     (sp_w_ready),
      .i_sp_w_data      (sp_w_data),
      .i_sp_w_last      (sp_w_last),
      .o_sp_b_valid     (sp_b_valid),
      .o_sp_b_id        (sp_b_id),
      .o_sp_b_resp      (sp_b_resp),
      .i_rf_ar_valid    (rf_ar_valid),
      .o_rf_ar_ready    (rf_ar_ready),
      .i_rf_ar_id       (rf_ar_id),
      .i_rf_ar_addr     (rf_ar_addr),
      .i_rf_ar_cancel   (rf_ar_cancel),
      .o_rf_ar_drop     (rf_ar_drop_valid),
      .o_rf_ar_drop_id  (rf_ar_drop_id),
      .o_rf_r_valid     (rf_r_valid),
      .i_rf_r_ready     (rf_r_ready),
      .o_rf_r_id        (rf_r_id),
      .o_rf_r_data      (rf_r_data),
      .o_rf_r_resp      (rf_r_resp),
      .o_rf_r_last      (rf_r_last),
      .i_bk_aw_valid    (bk_aw_valid),
      .o_bk_aw_ready    (bk_aw_ready),
      .i_bk_aw_addr     (bk_aw_addr),
      .i_bk_w_valid     (bk_w_valid),
      .o_bk_w_ready     (bk_w_ready),
      .i_bk_w_data      (bk_w_data),
      .i_bk_w_last      (bk_w_last),
      .o_bk_b_valid     (bk_b_valid),
      .o_bk_b_resp      (bk_b_resp),
      .i_bk_ar_valid    (bk_ar_valid),
      .o_bk_ar_ready    (bk_ar_ready),
      .i_bk_ar_addr     (bk_ar_addr),
      .o_bk_r_valid     (bk_r_valid),
      .o_bk_r_data      (bk_r_data),
      .o_bk_r_resp      (bk_r_resp),
      .o_bk_r_last      (bk_r_last),
      .o_axi_awvalid    (awvalid),
      .i_axi_awready    (awready),
      .o_axi_awid       (awid),
      .o_axi_awaddr     (awaddr),
      .o_axi_awlen      (awlen),
      .o_axi_awsize     (awsize),
      .o_axi_awburst    (awburst),
      .o_axi_wvalid     (wvalid),
      .i_axi_wready     (wready),
      .o_axi_wdata      (wdata),
      .o_axi_wstrb      (wstrb),
      .o_axi_wlast      (wlast),
      .i_axi_bvalid     (bvalid),
      .o_axi_bready     (bready),
      .i_axi_bid        (bid),
      .i_axi_bresp      (bresp),
      .o_axi_arvalid    (arvalid),
      .i_axi_arready    (arready),
      .o_axi_arid       (arid),
      .o_axi_araddr     (araddr),
      .o_axi_arlen      (arlen),
      .o_axi_arsize     (arsize),
      .o_axi_arburst    (arburst),
      .i_axi_rvalid     (rvalid),
      .o_axi_rready     (rready),
      .i_axi_rid        (rid),
      .i_axi_rdata      (rdata),
      .i_axi_rresp      (rresp),
      .i_axi_rlast      (rlast)
  );

  // test knobs
  string test_name;
  int unsigned used_pct;
  int unsigned result_lat_min;
  int unsigned result_lat_max;
  int unsigned ready_pct;
  int unsigned aw_ready_pct;
  int unsigned source_pct;
  bit axi_on;
  bit dwrr_on;
  bit model_on;

  // per-queue configuration and work, constant within a phase except at a commit
  logic [7:0] weight[NUM_QUEUES];
  logic [7:0] weight_before[NUM_QUEUES];
  int commit_cycle;
  qid_t active_queues[$];

  // DWRR model driven by the grant stream
  int unsigned m_def[NUM_QUEUES];
  int m_cur;
  bit m_visiting;
  int m_leave_at;
  bit m_rf_block;
  bit m_sp_block;
  int unsigned grants[NUM_QUEUES];
  int unsigned rf_grants;
  int unsigned sp_grants;
  int last_rf_grant_cycle;
  longint unsigned rf_gap_sum;
  int unsigned rf_gap_count;

  // runs of consecutive grants to one queue
  bit runs_on;
  int unsigned run_qid[$];
  int unsigned run_len[$];

  // engines
  bit rf_busy;
  int unsigned rf_due;
  qid_t rf_q;
  bit sp_busy;
  int unsigned sp_due;
  qid_t sp_q;
  bit last_used;

  // spill source: bursts in issue order, W after its own AW is generated
  int unsigned sp_seq;
  bit sp_id_busy[MAX_WRITE_BURSTS];
  longint unsigned sp_w_queue[$];
  int unsigned sp_w_beat;
  bit sp_aw_pending;

  // ring source
  bit bk_w_out;
  bit bk_r_out;
  int unsigned bk_seq;
  int unsigned bk_w_beat;
  bit bk_w_active;
  int unsigned bk_r_beat;
  longint unsigned bk_r_addr;

  // refill source
  bit rf_tag_busy[MAX_READ_TAGS];
  longint unsigned rf_tag_addr[MAX_READ_TAGS];
  int unsigned rf_tag_beat[MAX_READ_TAGS];
  int unsigned rf_seq;
  bit rf_ar_pending;
  // withdrawn reads: cancelled before the bus saw them, or held on the bus until taken
  bit withdraw_on;
  bit rf_shown[MAX_READ_TAGS];
  bit rf_handed[MAX_READ_TAGS];
  int rf_pend_tag;
  longint wd_fail_at = -1;
  bit ar_held;
  int unsigned n_rf_dropped;
  int unsigned n_rf_cancel_late;

  // failing spill writes: each burst and read belongs to one of a few queues, and refill
  // withdraws the reads of a failing write's queue until its abandon ends
  localparam int unsigned BH_QUEUES = 2;
  localparam int unsigned BH_CANCEL_LAT = 3;
  bit bhold_on;
  int unsigned sp_id_q[MAX_WRITE_BURSTS];
  int unsigned rf_tag_q[MAX_READ_TAGS];
  longint rf_tag_doom[MAX_READ_TAGS];
  longint bh_fail_at[BH_QUEUES];
  longint bh_until[BH_QUEUES];
  longint bh_cancel_due[$];
  int unsigned bh_cancel_q[$];
  int unsigned n_bh_fail;
  int unsigned n_bh_waiting;
  int unsigned n_bh_shown;

  // slave
  longint unsigned s_aw_order[$];
  int unsigned s_aw_ids[$];
  int unsigned s_w_beat;
  int unsigned s_b_ids[$];
  int unsigned s_b_due[$];
  bit s_r_live[READ_IDS];
  longint unsigned s_r_addr[READ_IDS];
  int unsigned s_r_beat[READ_IDS];
  bit s_wid_out[READ_IDS];

  int cycle;
  int unsigned errors;
  int unsigned n_sp_bursts;
  int unsigned n_rf_bursts;
  int unsigned n_bk_writes;
  int unsigned n_bk_reads;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [AXI_DATA_W-1:0] beat_data(longint unsigned addr, int unsigned beat);
    logic [AXI_DATA_W-1:0] data;
    data = {16{32'(addr >> 9) ^ 32'(beat * 32'h9E37_79B9)}};
    data[63:0] = {addr[39:0], 24'(beat)};
    return data;
  endfunction

  function automatic int unsigned quantum_of(int unsigned q);
    return 4 * ((weight[q] == 0) ? 1 : weight[q]);
  endfunction

  // the quantum a leave in cycle at adds: that of the configuration active then, except that a
  // leave in the first cycle of a new configuration adds the old one
  function automatic int unsigned quantum_at(int unsigned q, int at);
    logic [7:0] value;
    value = (commit_cycle >= 0 && at <= commit_cycle) ? weight_before[q] : weight[q];
    return 4 * ((value == 0) ? 1 : value);
  endfunction

  function automatic bit has_work(int unsigned q);
    return rf_work[q] || sp_work[q];
  endfunction

  // the operation the spec serves next on a queue, or -1 when its deficit covers none
  function automatic int next_op(int unsigned q, bit rf_block, bit sp_block);
    if (rf_work[q] && !rf_block && m_def[q] >= REFILL_COST) begin
      return 0;
    end
    if (sp_work[q] && !sp_block && m_def[q] >= SPILL_COST) begin
      return 1;
    end
    return -1;
  endfunction

  // leaving a queue: grows by the quantum when the deficit fell short, cleared without work
  task automatic model_leave(int unsigned q, bit rf_block, bit sp_block, int unsigned quantum);
    if (!has_work(q)) begin
      m_def[q] = 0;
    end else if ((rf_work[q] && !rf_block) || (sp_work[q] && !sp_block)) begin
      m_def[q] += quantum;
    end
  endtask

  task automatic model_grant(bit spill, int unsigned q);
    int unsigned p;
    int op;
    grants[q]++;
    if (m_visiting && q == m_cur && next_op(q, m_rf_block, m_sp_block) == int'(spill)) begin
      // stays on the queue
    end else begin
      if (m_visiting) begin
        op = next_op(m_cur, m_rf_block, m_sp_block);
        if (op >= 0) begin
          fail($sformatf(
               "left queue %0d with deficit %0d still covering its next operation",
               m_cur,
               m_def[m_cur]
               ));
        end
        model_leave(m_cur, m_rf_block, m_sp_block, quantum_at(m_cur, m_leave_at));
      end
      p = (m_cur + 1) % NUM_QUEUES;
      for (int step = 0; step < 3 * NUM_QUEUES; step++) begin
        if (has_work(p)) begin
          op = next_op(p, 1'b0, 1'b0);
          if (p == q) begin
            if (op == int'(spill)) begin
              break;
            end
            if (op >= 0) begin
              fail($sformatf(
                   "queue %0d: grant to %s, first visit calls for %0d",
                   q,
                   spill ? "spill" : "refill",
                   op
                   ));
              break;
            end
          end else if (op >= 0) begin
            fail($sformatf("queue %0d skipped with deficit %0d, grant went to %0d", p, m_def[p], q
                 ));
            break;
          end
          model_leave(p, 1'b0, 1'b0, quantum_of(p));
        end else begin
          m_def[p] = 0;
        end
        p = (p + 1) % NUM_QUEUES;
      end
      m_cur = q;
      m_visiting = 1'b1;
      m_leave_at = cycle - 1;
      m_rf_block = 1'b0;
      m_sp_block = 1'b0;
    end
    if (m_def[q] >= (spill ? SPILL_COST : REFILL_COST)) begin
      m_def[q] -= spill ? SPILL_COST : REFILL_COST;
    end
  endtask

  // the arbiter leaves a queue at the latest in the cycle of a result
  task automatic model_result(bit spill, int unsigned q, bit used);
    if (m_visiting && q == m_cur) begin
      m_leave_at = cycle - 1;
    end
    if (!used) begin
      m_def[q] += spill ? SPILL_COST : REFILL_COST;
      if (spill) begin
        m_sp_block = 1'b1;
      end else begin
        m_rf_block = 1'b1;
      end
    end
  endtask

  task automatic model_reset();
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      m_def[q]  = 0;
      grants[q] = 0;
    end
    m_cur = 0;
    m_visiting = 1'b0;
    m_leave_at = 0;
    m_rf_block = 1'b0;
    m_sp_block = 1'b0;
  endtask

  // spread a few active queues with random weights and kinds of work
  task automatic pick_queues(int unsigned count, bit mixed);
    rf_work = '0;
    sp_work = '0;
    active_queues.delete();
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      weight[q] = 8'($urandom_range(255));
    end
    for (int i = 0; i < int'(count); i++) begin
      qid_t q;
      int   kind;
      q = qid_t'($urandom_range(NUM_QUEUES - 1));
      weight[q] = 8'($urandom_range(6));
      kind = mixed ? $urandom_range(2) : 0;
      if (kind != 1) begin
        rf_work[q] = 1'b1;
      end
      if (kind != 0) begin
        sp_work[q] = 1'b1;
      end
      active_queues.push_back(q);
    end
  endtask

  function automatic int unsigned rf_open();
    int unsigned open;
    open = 0;
    foreach (rf_tag_busy[i]) begin
      open += 32'(rf_tag_busy[i]);
    end
    return open;
  endfunction

  task automatic configure();
    used_pct = 100;
    result_lat_min = 1;
    result_lat_max = 4;
    ready_pct = 70;
    source_pct = 50;
    axi_on = 1'b0;
    dwrr_on = 1'b1;
    case (test_name)
      "shares", "refused", "rate", "axi", "random", "clear", "aw_stall", "withdraw", "bresp_hold",
          "weight_commit":
      ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (test_name == "refused") begin
      used_pct = 75;
    end
    if (test_name == "rate") begin
      result_lat_min = 3;
      result_lat_max = 3;
    end
    if (test_name == "weight_commit") begin
      result_lat_min = 6;
      result_lat_max = 6;
    end
    withdraw_on = test_name == "withdraw";
    bhold_on = test_name == "bresp_hold";
    if (test_name == "axi" || test_name == "aw_stall" || withdraw_on || bhold_on) begin
      dwrr_on = 1'b0;
      axi_on  = 1'b1;
    end
    aw_ready_pct = ready_pct;
    if (test_name == "aw_stall") begin
      ready_pct = 100;
      aw_ready_pct = 15;
      source_pct = 10;
    end
    if (withdraw_on || bhold_on) begin
      ready_pct = 30;
    end
    if (test_name == "random") begin
      used_pct   = 90;
      ready_pct  = $urandom_range(100, 20);
      source_pct = $urandom_range(100, 20);
    end
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    init_done <= 1'b0;
    commit <= 1'b0;
    rf_result_valid <= 1'b0;
    sp_result_valid <= 1'b0;
    sp_aw_valid <= 1'b0;
    sp_w_valid <= 1'b0;
    rf_ar_valid <= 1'b0;
    rf_ar_cancel <= '0;
    ar_held = 1'b0;
    rf_r_ready <= 1'b0;
    bk_aw_valid <= 1'b0;
    bk_w_valid <= 1'b0;
    bk_ar_valid <= 1'b0;
    awready <= 1'b0;
    wready <= 1'b0;
    arready <= 1'b0;
    bvalid <= 1'b0;
    rvalid <= 1'b0;
    rf_busy = 1'b0;
    sp_busy = 1'b0;
    foreach (rf_tag_doom[t]) rf_tag_doom[t] = -1;
    foreach (bh_fail_at[q]) begin
      bh_fail_at[q] = -1;
      bh_until[q]   = -1;
    end
    bh_cancel_due.delete();
    bh_cancel_q.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (6) @(posedge clk);
    init_done <= 1'b1;
    @(posedge clk);
  endtask

  // the master's BREADY follows INIT_DONE through one register
  logic init_done_q;

  always @(posedge clk) begin
    init_done_q <= rst_n && init_done;
  end

  // ready outputs of the master must not follow a valid input in the same cycle
  always @(negedge clk) begin
    if (rst_n) begin
      logic rready_before;
      logic bready_before;
      logic rvalid_keep;
      logic bvalid_keep;
      rready_before = rready;
      bready_before = bready;
      rvalid_keep = rvalid;
      bvalid_keep = bvalid;
      rvalid = !rvalid_keep;
      bvalid = !bvalid_keep;
      #1;
      if (rready != rready_before || bready != bready_before) begin
        fail("RREADY or BREADY follows a valid input");
      end
      rvalid = rvalid_keep;
      bvalid = bvalid_keep;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      monitor();
      drive();
    end
  end

  task automatic monitor();
    // fixed burst form and master rules
    if (awvalid && (awlen != 8'd7 || awsize != 3'd6 || awburst != 2'b01 || awaddr[8:0] != 0)) begin
      fail("AW burst form");
    end
    if (arvalid && (arlen != 8'd7 || arsize != 3'd6 || arburst != 2'b01 || araddr[8:0] != 0)) begin
      fail("AR burst form");
    end
    if (wvalid && wstrb != '1) begin
      fail("WSTRB not all ones");
    end
    if (!init_done && (awvalid || wvalid || arvalid || bready || rready)) begin
      fail("master active before INIT_DONE");
    end
    if (init_done && init_done_q && !bready) begin
      fail("BREADY low after INIT_DONE");
    end
    if (sp_aw_valid && bk_aw_valid && sp_aw_ready) begin
      fail("spill address taken ahead of a ring address");
    end
    if (rf_ar_valid && bk_ar_valid && rf_ar_ready) begin
      fail("refill address taken ahead of a ring address");
    end

    // grants and results against the model
    if (rf_grant_valid && sp_grant_valid) begin
      fail("refill and spill granted together");
    end
    if ((rf_grant_valid || sp_grant_valid) && (rf_busy || sp_busy)) begin
      fail("grant with a grant outstanding");
    end
    if (rf_grant_valid) begin
      rf_busy = 1'b1;
      rf_q = rf_grant_qid;
      rf_due = cycle + $urandom_range(result_lat_max, result_lat_min) - 1;
      rf_grants++;
      if (last_rf_grant_cycle >= 0) begin
        rf_gap_sum += cycle - last_rf_grant_cycle;
        rf_gap_count++;
      end
      last_rf_grant_cycle = cycle;
      if (model_on) begin
        model_grant(1'b0, rf_grant_qid);
      end
    end
    if (sp_grant_valid) begin
      sp_busy = 1'b1;
      sp_q = sp_grant_qid;
      sp_due = cycle + $urandom_range(result_lat_max, result_lat_min) - 1;
      sp_grants++;
      if (model_on) begin
        model_grant(1'b1, sp_grant_qid);
      end
    end
    if (runs_on && (rf_grant_valid || sp_grant_valid)) begin
      int unsigned q;
      q = rf_grant_valid ? rf_grant_qid : sp_grant_qid;
      if (run_qid.size() != 0 && run_qid[run_qid.size()-1] == q) begin
        run_len[run_len.size()-1]++;
      end else begin
        run_qid.push_back(q);
        run_len.push_back(1);
      end
    end
    if (rf_result_valid && model_on) begin
      model_result(1'b0, rf_q, rf_result_used);
    end
    if (sp_result_valid && model_on) begin
      model_result(1'b1, sp_q, sp_result_used);
    end

    // write address on the bus
    if (awvalid && awready) begin
      s_aw_order.push_back(awaddr);
      s_aw_ids.push_back(awid);
      if (awid == AXI_RING_ID) begin
        if (awaddr < RING_W_BASE) begin
          fail("ring ID on a spill burst");
        end
      end else if (awid >= MAX_WRITE_BURSTS || awaddr < SPILL_BASE || awaddr >= REFILL_BASE) begin
        fail($sformatf("spill burst with ID %0d at %0h", awid, awaddr));
      end
      if (s_wid_out[awid]) begin
        fail($sformatf("write ID %0d reused while outstanding", awid));
      end
      s_wid_out[awid] = 1'b1;
    end

    // write data follows the address order
    if (wvalid && wready) begin
      if (s_aw_order.size() == 0) begin
        fail("write data before its address");
      end else begin
        if (wdata != beat_data(s_aw_order[0], s_w_beat)) begin
          fail($sformatf("write beat %0d of burst %0h out of order", s_w_beat, s_aw_order[0]));
        end
        if (wlast != (s_w_beat == 7)) begin
          fail("WLAST out of place");
        end
        s_w_beat++;
        if (wlast) begin
          s_w_beat = 0;
          void'(s_aw_order.pop_front());
          s_b_ids.push_back(s_aw_ids.pop_front());
          s_b_due.push_back(cycle + $urandom_range(30, 1));
        end
      end
    end

    // a read cancelled before it is first shown never reaches the bus
    if (arvalid && arid != AXI_RING_ID && !ar_held) begin
      if (rf_ar_cancel[rd_tag_t'(arid)]) begin
        fail($sformatf("read of cancelled tag %0d first presented", arid));
      end
      if (rf_tag_doom[rd_tag_t'(arid)] >= 0 && cycle > rf_tag_doom[rd_tag_t'(arid)]) begin
        fail($sformatf(
             "read of tag %0d of queue %0d first presented after the failing write at cycle %0d",
             arid,
             rf_tag_q[rd_tag_t'(arid)],
             rf_tag_doom[rd_tag_t'(arid)]
             ));
      end
      rf_shown[rd_tag_t'(arid)] = 1'b1;
    end
    if (arvalid && arid != AXI_RING_ID && ar_held && rf_ar_cancel[rd_tag_t'(arid)]) begin
      n_rf_cancel_late++;
    end
    ar_held = arvalid && !arready;
    if (rf_ar_drop_valid) begin
      if (!rf_ar_cancel[rf_ar_drop_id] || !rf_tag_busy[rf_ar_drop_id] || rf_shown[rf_ar_drop_id])
      begin
        fail($sformatf(
             "read of tag %0d withdrawn, cancelled %0d, busy %0d, shown %0d",
             rf_ar_drop_id,
             rf_ar_cancel[rf_ar_drop_id],
             rf_tag_busy[rf_ar_drop_id],
             rf_shown[rf_ar_drop_id]
             ));
      end
      rf_tag_busy[rf_ar_drop_id] = 1'b0;
      rf_tag_doom[rf_ar_drop_id] = -1;
      n_rf_dropped++;
    end

    // read address on the bus
    if (arvalid && arready) begin
      if (arid > AXI_RING_ID || s_r_live[arid]) begin
        fail($sformatf("read ID %0d unused or outstanding", arid));
      end else begin
        if ((arid == AXI_RING_ID) != (araddr >= RING_R_BASE)) begin
          fail("read ID does not match its source");
        end
        s_r_live[arid] = 1'b1;
        s_r_addr[arid] = araddr;
        s_r_beat[arid] = 0;
      end
    end

    // responses routed by ID
    if (sp_b_valid) begin
      if (sp_b_id >= MAX_WRITE_BURSTS || !sp_id_busy[sp_b_id]) begin
        fail($sformatf("spill response with ID %0d not outstanding", sp_b_id));
      end else begin
        sp_id_busy[sp_b_id] = 1'b0;
        n_sp_bursts++;
      end
    end
    if (bk_b_valid) begin
      if (!bk_w_out) begin
        fail("ring write response with none outstanding");
      end
      bk_w_out = 1'b0;
      n_bk_writes++;
    end
    if (rf_r_valid && rf_r_ready) begin
      if (rf_r_id >= MAX_READ_TAGS || !rf_tag_busy[rf_r_id]) begin
        fail($sformatf("refill data with tag %0d not outstanding", rf_r_id));
      end else begin
        if (rf_r_data != beat_data(rf_tag_addr[rf_r_id], rf_tag_beat[rf_r_id])) begin
          fail($sformatf("refill tag %0d beat %0d data", rf_r_id, rf_tag_beat[rf_r_id]));
        end
        if (rf_r_last != (rf_tag_beat[rf_r_id] == 7)) begin
          fail("refill RLAST out of place");
        end
        rf_tag_beat[rf_r_id]++;
        if (rf_r_last) begin
          rf_tag_busy[rf_r_id] = 1'b0;
          rf_tag_doom[rf_r_id] = -1;
          n_rf_bursts++;
        end
      end
    end
    if (bk_r_valid) begin
      if (!bk_r_out) begin
        fail("ring read data with none outstanding");
      end else begin
        if (bk_r_data != beat_data(bk_r_addr, bk_r_beat)) begin
          fail($sformatf("ring read beat %0d data", bk_r_beat));
        end
        bk_r_beat++;
        if (bk_r_last) begin
          bk_r_out = 1'b0;
          n_bk_reads++;
        end
      end
    end

    // the bus side of the slave
    if (bvalid && bready) begin
      s_wid_out[bid] = 1'b0;
    end

    // a failing spill write dooms every read of its queue not yet presented
    if (bhold_on && bvalid && bready && bid != AXI_RING_ID && bresp != 2'b00) begin
      int unsigned q;
      q = sp_id_q[bid];
      n_bh_fail++;
      bh_fail_at[q] = cycle;
      bh_until[q]   = cycle + $urandom_range(200, 20);
      bh_cancel_due.push_back(cycle + BH_CANCEL_LAT);
      bh_cancel_q.push_back(q);
      foreach (rf_tag_busy[t]) begin
        if (rf_tag_busy[t] && rf_tag_q[t] == q && rf_tag_doom[t] < 0) begin
          rf_tag_doom[t] = cycle;
          if (!rf_shown[t]) begin
            n_bh_waiting++;
          end else if (ar_held && arid == AXI_ID_W'(t)) begin
            n_bh_shown++;
          end
        end
      end
    end
    if (rvalid && rready) begin
      s_r_beat[rid]++;
      if (rlast) begin
        s_r_live[rid] = 1'b0;
      end
    end

    // source handshakes
    if (sp_aw_valid && sp_aw_ready) begin
      sp_aw_pending = 1'b0;
    end
    if (sp_w_valid && sp_w_ready) begin
      sp_w_beat++;
      if (sp_w_last) begin
        sp_w_beat = 0;
        void'(sp_w_queue.pop_front());
      end
    end
    if (rf_ar_valid && rf_ar_ready) begin
      rf_ar_pending = 1'b0;
      rf_handed[rf_pend_tag] = 1'b1;
    end
    if (bk_aw_valid && bk_aw_ready) begin
      bk_w_active = 1'b1;
    end
    if (bk_w_valid && bk_w_ready) begin
      bk_w_beat++;
      if (bk_w_last) begin
        bk_w_active = 1'b0;
      end
    end
  endtask

  task automatic drive();
    // engines answer their grants
    rf_result_valid <= 1'b0;
    sp_result_valid <= 1'b0;
    if (rf_busy && cycle >= int'(rf_due)) begin
      rf_busy = 1'b0;
      rf_result_valid <= 1'b1;
      rf_result_used  <= ($urandom_range(99) < used_pct) && rf_work[rf_q];
    end
    if (sp_busy && cycle >= int'(sp_due)) begin
      sp_busy = 1'b0;
      sp_result_valid <= 1'b1;
      sp_result_used  <= ($urandom_range(99) < used_pct) && sp_work[sp_q];
    end

    // configuration read port, one cycle
    qcfg <= '0;
    qcfg.dram_weight <= weight[qcfg_rd_qid];
    qcfg.quantum <= 16'($urandom());

    // slave
    awready <= $urandom_range(99) < aw_ready_pct;
    wready <= $urandom_range(99) < ready_pct;
    arready <= $urandom_range(99) < ready_pct;
    bvalid <= 1'b0;
    for (int i = 0; i < s_b_ids.size(); i++) begin
      if (cycle >= int'(s_b_due[i]) && $urandom_range(1)) begin
        bvalid <= 1'b1;
        bid <= AXI_ID_W'(s_b_ids[i]);
        if (bhold_on) begin
          bresp <= ($urandom_range(99) < 8) ? 2'b10 : 2'b00;
        end else if (withdraw_on) begin
          // a failing write holds new refill reads for three cycles, so failures are kept
          // rare to leave reads waiting on the bus for the cancels
          bresp <= ($urandom_range(7) == 0) ? 2'b10 : 2'b00;
        end else begin
          bresp <= 2'($urandom_range(3));
        end
        s_b_ids.delete(i);
        s_b_due.delete(i);
        break;
      end
    end
    if (!(rvalid && !rready)) begin
      int candidates[$];
      rvalid <= 1'b0;
      for (int id = 0; id < int'(READ_IDS); id++) begin
        if (s_r_live[id] && s_r_beat[id] < 8) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() != 0 && $urandom_range(99) < ready_pct) begin
        int id;
        id = candidates[$urandom_range(candidates.size()-1)];
        rvalid <= 1'b1;
        rid <= AXI_ID_W'(id);
        rdata <= beat_data(s_r_addr[id], s_r_beat[id]);
        rresp <= 2'($urandom_range(3));
        rlast <= s_r_beat[id] == 7;
      end
    end

    // spill source
    if (axi_on && !sp_aw_pending && $urandom_range(99) < source_pct) begin
      int free_id;
      free_id = -1;
      for (int i = 0; i < int'(MAX_WRITE_BURSTS); i++) begin
        if (!sp_id_busy[i] && (free_id < 0 || $urandom_range(3) == 0)) begin
          free_id = i;
        end
      end
      if (free_id >= 0) begin
        longint unsigned addr;
        addr = SPILL_BASE + 64'(sp_seq) * 512;
        sp_seq++;
        sp_id_busy[free_id] = 1'b1;
        sp_id_q[free_id] = bhold_on ? $urandom_range(BH_QUEUES - 1) : 0;
        sp_aw_pending = 1'b1;
        sp_aw_id   <= AXI_ID_W'(free_id);
        sp_aw_addr <= AXI_ADDR_W'(addr);
        sp_w_queue.push_back(addr);
      end
    end
    sp_aw_valid <= sp_aw_pending;
    if (!(sp_w_valid && !sp_w_ready)) begin
      sp_w_valid <= 1'b0;
    end
    if (!(sp_w_valid && !sp_w_ready) && sp_w_queue.size() != 0 && $urandom_range(
            99
        ) < source_pct + 20) begin
      sp_w_valid <= 1'b1;
      sp_w_data  <= beat_data(sp_w_queue[0], sp_w_beat);
      sp_w_last  <= sp_w_beat == 7;
    end

    // refill source
    if (axi_on && !rf_ar_pending && $urandom_range(99) < source_pct) begin
      int tag;
      tag = $urandom_range(MAX_READ_TAGS - 1);
      if (!rf_tag_busy[tag]) begin
        rf_tag_busy[tag] = 1'b1;
        rf_tag_addr[tag] = REFILL_BASE + 64'(rf_seq) * 512;
        rf_tag_beat[tag] = 0;
        rf_shown[tag] = 1'b0;
        rf_handed[tag] = 1'b0;
        rf_pend_tag = tag;
        rf_ar_cancel[tag] <= 1'b0;
        rf_tag_q[tag] = bhold_on ? $urandom_range(BH_QUEUES - 1) : 0;
        rf_tag_doom[tag] = -1;
        // refill withdraws a read issued for a queue between its failing write and the end
        // of the abandon, at once from the cycle its cancel bits are set
        if (bhold_on && bh_fail_at[rf_tag_q[tag]] >= 0 && cycle <= bh_until[rf_tag_q[tag]]) begin
          rf_tag_doom[tag] = bh_fail_at[rf_tag_q[tag]];
          if (cycle >= bh_fail_at[rf_tag_q[tag]] + BH_CANCEL_LAT) begin
            rf_ar_cancel[tag] <= 1'b1;
          end
        end
        rf_seq++;
        rf_ar_pending = 1'b1;
        rf_ar_id   <= AXI_ID_W'(tag);
        rf_ar_addr <= AXI_ADDR_W'(rf_tag_addr[tag]);
      end
    end
    rf_ar_valid <= rf_ar_pending;
    rf_r_ready  <= $urandom_range(99) < ready_pct;

    // Abandon: cancel a refill tag still outstanding. Refill raises the cancel bit of a read
    // that it has handed over only in a cycle in which the arbiter holds new reads, the four
    // cycles after a failing write response here, so outside them a read already on the bus
    // is cancelled.
    if (bvalid && bready && bid != AXI_RING_ID && bresp != 2'b00) begin
      wd_fail_at = cycle;
    end
    if (withdraw_on && axi_on && wd_fail_at >= 0 && cycle <= wd_fail_at + 2
        && $urandom_range(99) < 50) begin
      foreach (rf_tag_busy[t]) begin
        if (rf_tag_busy[t] && rf_handed[t] && !rf_shown[t]) begin
          rf_ar_cancel[t] <= 1'b1;
          break;
        end
      end
    end
    if (withdraw_on && axi_on && $urandom_range(99) < 5) begin
      int tag;
      tag = (arvalid && !arready && arid != AXI_RING_ID) ? int'(arid) : $urandom_range(MAX_READ_TAGS - 1);
      if (rf_tag_busy[tag] && rf_shown[tag]) begin
        rf_ar_cancel[tag] <= 1'b1;
      end
    end

    // refill's cancel bits for the queue of a failing write
    while (bh_cancel_due.size() != 0 && cycle >= bh_cancel_due[0]) begin
      int unsigned q;
      q = bh_cancel_q.pop_front();
      void'(bh_cancel_due.pop_front());
      foreach (rf_tag_busy[t]) begin
        if (rf_tag_busy[t] && rf_tag_q[t] == q && rf_tag_doom[t] >= 0) begin
          rf_ar_cancel[t] <= 1'b1;
        end
      end
    end

    // ring source: one write and one read at a time
    if (axi_on && !bk_w_out && $urandom_range(99) < source_pct / 4) begin
      bk_w_out  = 1'b1;
      bk_w_beat = 0;
      bk_aw_addr  <= AXI_ADDR_W'(RING_W_BASE + 64'(bk_seq) * 512);
      bk_aw_valid <= 1'b1;
      bk_seq++;
    end else if (bk_aw_valid && bk_aw_ready) begin
      bk_aw_valid <= 1'b0;
    end
    bk_w_valid <= 1'b0;
    if (bk_w_active && bk_w_beat < 8 && !(bk_w_valid && bk_w_ready && bk_w_last)) begin
      bk_w_valid <= 1'b1;
      bk_w_data  <= beat_data(bk_aw_addr, bk_w_beat);
      bk_w_last  <= bk_w_beat == 7;
    end
    if (axi_on && !bk_r_out && $urandom_range(99) < source_pct / 4) begin
      bk_r_out  = 1'b1;
      bk_r_beat = 0;
      bk_r_addr = RING_R_BASE + 64'(bk_seq) * 512;
      bk_seq++;
      bk_ar_addr  <= AXI_ADDR_W'(bk_r_addr);
      bk_ar_valid <= 1'b1;
    end else if (bk_ar_valid && bk_ar_ready) begin
      bk_ar_valid <= 1'b0;
    end
  endtask

  // constant work per phase, checked grant by grant
  task automatic run_dwrr_phase(int unsigned count, int unsigned grants_wanted, bit mixed);
    int unsigned start;
    model_reset();
    pick_queues(count, mixed);
    model_on = 1'b1;
    start = cycle;
    while (rf_grants + sp_grants < grants_wanted && cycle - start < 200000) @(posedge clk);
    if (rf_grants + sp_grants < grants_wanted) begin
      fail($sformatf("only %0d grants", rf_grants + sp_grants));
    end
    foreach (active_queues[i]) begin
      qid_t q;
      q = active_queues[i];
      $display("tb_dram_arb: queue %4d weight %0d rf %0d sp %0d grants %0d", q, weight[q],
               rf_work[q], sp_work[q], grants[q]);
    end
  endtask

  // work of one queue drops and returns while another is served, which clears its deficit
  task automatic run_clear();
    qid_t short_q;
    qid_t long_q;
    int unsigned drops;
    model_reset();
    rf_work = '0;
    sp_work = '0;
    short_q = qid_t'($urandom_range(NUM_QUEUES - 1));
    long_q = qid_t'((short_q + $urandom_range(NUM_QUEUES - 1, 1)) % NUM_QUEUES);
    weight[short_q] = 8'($urandom_range(2, 1));
    weight[long_q] = 8'd40;
    rf_work[short_q] = 1'b1;
    rf_work[long_q] = 1'b1;
    if ($urandom_range(1)) begin
      rf_work[short_q] = 1'b0;
      sp_work[short_q] = 1'b1;
    end
    active_queues = '{short_q, long_q};
    model_on = 1'b1;
    drops = 0;
    while (drops < 200 && cycle < 400000) begin
      @(posedge clk);
      if (m_visiting && m_cur == long_q && m_def[long_q] >= 40 && $urandom_range(3) == 0) begin
        bit was_rf;
        was_rf = rf_work[short_q];
        rf_work[short_q] = 1'b0;
        sp_work[short_q] = 1'b0;
        m_def[short_q] = 0;
        repeat ($urandom_range(12, 2)) @(posedge clk);
        rf_work[short_q] = was_rf;
        sp_work[short_q] = !was_rf;
        drops++;
        while (m_cur == long_q) @(posedge clk);
      end
    end
    if (drops < 200 || grants[short_q] == 0) begin
      fail($sformatf("%0d drops, %0d grants to the short queue", drops, grants[short_q]));
    end
    foreach (active_queues[i]) begin
      $display("tb_dram_arb: queue %4d weight %0d rf %0d sp %0d grants %0d", active_queues[i],
               weight[active_queues[i]], rf_work[active_queues[i]], sp_work[active_queues[i]],
               grants[active_queues[i]]);
    end
  endtask

  // A weight change as a COMMIT makes it: the commit input is high in the first cycle of the
  // new configuration, and reads from that cycle on return the new weight. Called at a negedge.
  task automatic commit_weight(qid_t q, logic [7:0] value);
    weight_before = weight;
    weight[q] = value;
    commit = 1'b1;
    commit_cycle = cycle;
    @(negedge clk);
    commit = 1'b0;
  endtask

  // a visit of q with at least 12 grants to go, so that no leave falls near what follows
  task automatic wait_inside_visit(qid_t q, int start);
    while (!(m_visiting && m_cur == int'(q) && m_def[q] >= 12) && cycle - start < 100000) begin
      @(negedge clk);
    end
    if (!(m_visiting && m_cur == int'(q) && m_def[q] >= 12)) begin
      fail($sformatf("no visit of queue %0d with 12 grants to go", q));
    end
  endtask

  // n-th run of grants to q that another queue's run has ended, or -1
  function automatic int ended_run(int unsigned q, int n);
    int seen;
    seen = 0;
    for (int i = 0; i + 1 < run_qid.size(); i++) begin
      if (run_qid[i] == q) begin
        seen++;
        if (seen == n) begin
          return i;
        end
      end
    end
    return -1;
  endfunction

  task automatic check_run(int index, int unsigned q, int unsigned expected, string what);
    if (index < 0) begin
      fail($sformatf("queue %0d: no run of grants for %s", q, what));
    end else if (run_qid[index] != q || run_len[index] != expected) begin
      fail($sformatf(
           "%s: %0d grants to queue %0d, expected %0d to queue %0d",
           what,
           run_len[index],
           run_qid[index],
           expected,
           q
           ));
    end
  endtask

  // One queue alone with DRAM work has its weight changed inside a visit, or while it has no
  // work (queue 0, the arbiter's queue after reset). A second queue gets work long after, inside
  // another visit, and a commit changes the second queue's weight while the look-ahead reads it.
  task automatic run_weight_commit(bit rising, bit idle);
    qid_t lone_q;
    qid_t other_q;
    logic [7:0] old_weight;
    logic [7:0] new_weight;
    int arrive_cycle;
    int start;
    int unsigned left_at_arrival;
    string what;
    model_reset();
    rf_work = '0;
    sp_work = '0;
    lone_q  = idle ? '0 : qid_t'($urandom_range(NUM_QUEUES - 1));
    other_q = qid_t'((lone_q + $urandom_range(NUM_QUEUES - 1, 1)) % NUM_QUEUES);
    if (rising) begin
      old_weight = 8'($urandom_range(12, 4));
      new_weight = 8'($urandom_range(100, 40));
    end else begin
      old_weight = 8'($urandom_range(100, 40));
      new_weight = 8'($urandom_range(12, 4));
    end
    weight[lone_q] = old_weight;
    weight[other_q] = 8'($urandom_range(2));
    active_queues = '{lone_q, other_q};
    model_on = 1'b1;
    start = cycle;
    @(negedge clk);
    rf_work[lone_q] = 1'b1;

    // weight change
    repeat ($urandom_range(400, 50)) @(negedge clk);
    if (idle) begin
      rf_work[lone_q] = 1'b0;
      repeat (20) @(negedge clk);
      // the arbiter has left the queue and cleared its deficit
      m_def[lone_q] = 0;
      m_visiting = 1'b0;
      commit_weight(lone_q, new_weight);
      repeat ($urandom_range(100, 20)) @(negedge clk);
      rf_work[lone_q] = 1'b1;
    end else begin
      wait_inside_visit(lone_q, start);
      commit_weight(lone_q, new_weight);
    end
    what = $sformatf("queue %0d weight %0d to %0d in cycle %0d", lone_q, old_weight, new_weight,
                     commit_cycle);

    // the second queue, long after
    repeat ($urandom_range(3000, 500)) @(negedge clk);
    wait_inside_visit(lone_q, start);
    rf_work[other_q] = 1'b1;
    arrive_cycle = cycle;
    left_at_arrival = m_def[lone_q];
    run_qid.delete();
    run_len.delete();
    runs_on = 1'b1;
    repeat ($urandom_range(8, 4)) @(negedge clk);
    commit_weight(other_q, 8'($urandom_range(9, 4)));
    while (ended_run(other_q, 2) < 0 && cycle - start < 200000) @(negedge clk);
    runs_on = 1'b0;

    // The lone queue finishes its visit, and the leave that finds the second queue adds the
    // quantum of the new weight. The second queue's first visit has no deficit, so that quantum
    // is spent before the second queue's first grant.
    check_run(ended_run(lone_q, 1), lone_q, left_at_arrival + quantum_of(lone_q), $sformatf(
              "%s, from cycle %0d to the first grant of queue %0d", what, arrive_cycle, other_q));
    what = $sformatf("queue %0d weight %0d in cycle %0d", other_q, weight[other_q], commit_cycle);
    check_run(ended_run(other_q, 1), other_q, quantum_of(other_q), {what, ", its first run"});
    what = $sformatf("queue %0d weight %0d, between the runs of queue %0d", lone_q, new_weight,
                     other_q);
    check_run(ended_run(lone_q, 2), lone_q, quantum_of(lone_q), what);
    $display("tb_dram_arb weight_commit: queue %0d weight %0d to %0d, queue %0d from cycle %0d",
             lone_q, old_weight, new_weight, other_q, arrive_cycle);
  endtask

  // Two queues share the bursts, and a commit changes the first one's weight in the cycle
  // offset from a leave: of the first queue, or of the second one, which takes the first.
  task automatic run_commit_offset(bit at_leave, int offset, logic [7:0] old_weight,
                                   logic [7:0] new_weight);
    qid_t first_q;
    qid_t second_q;
    qid_t watch_q;
    int start;
    int leave_cycle;
    int unsigned expected;
    string what;
    model_reset();
    rf_work = '0;
    sp_work = '0;
    first_q = qid_t'($urandom_range(NUM_QUEUES - 1));
    second_q = qid_t'((first_q + $urandom_range(NUM_QUEUES - 1, 1)) % NUM_QUEUES);
    weight[first_q] = old_weight;
    weight[second_q] = 8'($urandom_range(3));
    active_queues = '{first_q, second_q};
    model_on = 1'b1;
    start = cycle;
    @(negedge clk);
    rf_work[first_q]  = 1'b1;
    rf_work[second_q] = 1'b1;
    repeat ($urandom_range(300, 100)) @(negedge clk);

    // the last grant of a visit; every result is used, so the queue is left in the cycle of its
    // result
    watch_q = at_leave ? first_q : second_q;
    while (!(m_visiting && m_cur == int'(watch_q) && m_def[watch_q] == 0 && rf_busy &&
             rf_q == watch_q) && cycle - start < 100000) begin
      @(negedge clk);
    end
    leave_cycle = int'(rf_due);
    if (cycle > leave_cycle + offset) begin
      fail($sformatf(
           "queue %0d left in cycle %0d, too soon for offset %0d", watch_q, leave_cycle, offset));
    end
    run_qid.delete();
    run_len.delete();
    runs_on = 1'b1;
    while (cycle < leave_cycle + offset) @(negedge clk);
    commit_weight(first_q, new_weight);
    what = $sformatf(
        "queue %0d weight %0d to %0d in cycle %0d, queue %0d left in cycle %0d",
        first_q,
        old_weight,
        new_weight,
        commit_cycle,
        watch_q,
        leave_cycle
    );
    while (ended_run(first_q, 2) < 0 && cycle - start < 200000) @(negedge clk);
    runs_on  = 1'b0;

    // the first run after the commit spends what the leave before it added
    expected = at_leave ? quantum_at(first_q, leave_cycle) : quantum_at(first_q, start);
    check_run(ended_run(first_q, 1), first_q, expected, what);
    check_run(ended_run(first_q, 2), first_q, quantum_of(first_q), {what, ", second run"});
    $display("tb_dram_arb weight_commit: %s", what);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "shares";
    end
    configure();
    cycle = 0;
    errors = 0;
    model_on = 1'b0;
    runs_on = 1'b0;
    commit = 1'b0;
    commit_cycle = -1;
    last_rf_grant_cycle = -1;
    rf_work = '0;
    sp_work = '0;
    for (int q = 0; q < int'(NUM_QUEUES); q++) begin
      weight[q] = '0;
    end
    model_reset();
    reset_dut();

    if (test_name == "rate") begin
      rf_work = '0;
      sp_work = '0;
      rf_work[77] = 1'b1;
      weight[77] = 8'd1;
      model_on = 1'b1;
      repeat (2000) @(posedge clk);
      if (rf_gap_count < 100 || rf_gap_sum > 9 * rf_gap_count / 2) begin
        fail($sformatf(
             "one queue: %0d refill grants, %0d cycles apart on average",
             rf_gap_count,
             rf_gap_sum / (rf_gap_count + 1)
             ));
      end
      $display("tb_dram_arb rate: one queue, %0d grants, %0d.%02d cycles apart", rf_gap_count,
               rf_gap_sum / rf_gap_count, (100 * rf_gap_sum / rf_gap_count) % 100);
      rf_gap_sum = 0;
      rf_gap_count = 0;
      last_rf_grant_cycle = -1;
      rf_work = '0;
      model_on = 1'b0;
      repeat (50) @(posedge clk);
      model_reset();
      reset_dut();
      model_on = 1'b1;
      for (int i = 0; i < 8; i++) begin
        rf_work[100*i+3] = 1'b1;
        weight[100*i+3]  = 8'd1;
      end
      last_rf_grant_cycle = -1;
      repeat (4000) @(posedge clk);
      if (rf_gap_count < 100 || rf_gap_sum > 5 * rf_gap_count) begin
        fail($sformatf(
             "eight queues: %0d refill grants, %0d cycles apart on average",
             rf_gap_count,
             rf_gap_sum / (rf_gap_count + 1)
             ));
      end
      $display("tb_dram_arb rate: eight queues, %0d grants, %0d.%02d cycles apart", rf_gap_count,
               rf_gap_sum / rf_gap_count, (100 * rf_gap_sum / rf_gap_count) % 100);
    end else if (test_name == "clear") begin
      run_clear();
    end else if (test_name == "weight_commit") begin
      for (int phase = 0; phase < 14; phase++) begin
        logic [7:0] old_weight;
        logic [7:0] new_weight;
        bit rising;
        rising = phase % 2 == 0;
        old_weight = rising ? 8'($urandom_range(12, 1)) : 8'($urandom_range(100, 40));
        new_weight = rising ? 8'($urandom_range(100, 40)) : 8'($urandom_range(12, 1));
        // weight 0 counts as 1, on both load paths
        if (phase == 4 || phase == 10) begin
          old_weight = 8'd255;
          new_weight = 8'd0;
        end else if (phase == 5 || phase == 11) begin
          old_weight = 8'd0;
          new_weight = 8'd255;
        end
        if (phase < 2) begin
          run_weight_commit(rising, 1'b0);
        end else if (phase < 8) begin
          run_commit_offset(1'b1, phase - 5, old_weight, new_weight);
        end else if (phase < 13) begin
          run_commit_offset(1'b0, phase - 10, old_weight, new_weight);
        end else begin
          run_weight_commit(1'b1, 1'b1);
        end
        model_on = 1'b0;
        rf_work  = '0;
        repeat (50) @(posedge clk);
        reset_dut();
        commit_cycle = -1;
      end
    end else if (dwrr_on) begin
      run_dwrr_phase(12, 3000, 1'b0);
      model_on = 1'b0;
      rf_work  = '0;
      sp_work  = '0;
      repeat (50) @(posedge clk);
      reset_dut();
      rf_grants = 0;
      sp_grants = 0;
      axi_on = test_name == "random";
      run_dwrr_phase(16, 4000, 1'b1);
      if (sp_grants == 0) begin
        fail("no spill grant");
      end
      if (axi_on) begin
        repeat (20000) @(posedge clk);
      end
    end else begin
      repeat (30000) @(posedge clk);
    end

    // let the sources finish
    axi_on = 1'b0;
    repeat (TIMEOUT) begin
      if (!bk_w_out && !bk_r_out && sp_w_queue.size() == 0 && !sp_aw_pending && !rf_ar_pending &&
          s_b_ids.size() == 0 && rf_open() == 0) begin
        break;
      end
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    foreach (sp_id_busy[i]) begin
      if (sp_id_busy[i]) begin
        fail($sformatf("spill ID %0d never answered", i));
      end
    end
    foreach (rf_tag_busy[i]) begin
      if (rf_tag_busy[i]) begin
        fail($sformatf("refill tag %0d never completed", i));
      end
    end
    if (bk_w_out || bk_r_out) begin
      fail("ring burst never completed");
    end
    if (bhold_on && (n_bh_fail == 0 || n_bh_waiting == 0 || n_bh_shown == 0 || n_rf_dropped == 0)) begin
      fail($sformatf(
           "%0d failing writes, %0d reads waiting and %0d shown at one, %0d withdrawn",
           n_bh_fail,
           n_bh_waiting,
           n_bh_shown,
           n_rf_dropped
           ));
    end
    if (withdraw_on && (n_rf_dropped == 0 || n_rf_cancel_late == 0)) begin
      fail(
          $sformatf(
          "%0d reads withdrawn, %0d cycles of a held read cancelled", n_rf_dropped, n_rf_cancel_late
          ));
    end
    if (test_name inside {"axi", "random", "aw_stall", "withdraw", "bresp_hold"} && (n_sp_bursts == 0 || n_rf_bursts == 0 ||
                                               n_bk_writes == 0 || n_bk_reads == 0)) begin
      fail("a DRAM user saw no traffic");
    end
    $display("tb_dram_arb %s: %0d refill grants, %0d spill grants", test_name, rf_grants,
             sp_grants);
    if (withdraw_on) begin
      $display("tb_dram_arb %s: %0d refill reads withdrawn, %0d cycles of a held read cancelled",
               test_name, n_rf_dropped, n_rf_cancel_late);
    end
    if (bhold_on) begin
      $display(
          "tb_dram_arb %s: %0d failing writes, %0d reads waiting and %0d shown at one, %0d withdrawn",
          test_name, n_bh_fail, n_bh_waiting, n_bh_shown, n_rf_dropped);
    end
    $display("tb_dram_arb %s: %0d spill, %0d refill, %0d ring write, %0d ring read bursts",
             test_name, n_sp_bursts, n_rf_bursts, n_bk_writes, n_bk_reads);
    if (errors == 0) begin
      $display("PASS tb_dram_arb %s", test_name);
    end else begin
      $display("FAIL tb_dram_arb %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
