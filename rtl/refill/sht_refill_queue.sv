module sht_refill_queue
  import sht_pkg::*;
  import sht_refill_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  cell_cnt_t                   i_refill_pool_size,
    input  cell_cnt_t                   i_refill_used,
    // active per-queue configuration
    output logic                        o_qcfg_rd_valid,
    output qid_t                        o_qcfg_rd_qid,
    // only REFILL_TARGET is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  qcfg_t                       i_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // cells of H after enqueue-side changes and after launches
    input  logic                        i_hcnt_valid,
    input  qid_t                        i_hcnt_qid,
    input  cell_cnt_t                   i_hcnt_cells,
    input  logic                        i_evt_deq_valid,
    // only the queue and the cells in H are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  qm_evt_t                     i_evt_deq,
    /* verilator lint_on UNUSEDSIGNAL */
    // spill engine
    input  logic                        i_seg_start_valid,
    input  seg_start_t                  i_seg_start,
    input  logic                        i_blk_written_valid,
    input  qid_t                        i_blk_written_qid,
    // dram arbiter
    output logic       [NUM_QUEUES-1:0] o_rf_work,
    output logic       [NUM_QUEUES-1:0] o_rf_pend,
    input  logic                        i_rf_grant_valid,
    input  qid_t                        i_rf_grant_qid,
    output logic                        o_rf_result_valid,
    output logic                        o_rf_result_used,
    // reservation towards admission
    output logic                        o_rsv_valid,
    input  logic                        i_rsv_ready,
    output rf_evt_t                     o_rsv,
    input  logic                        i_rsv_resp_valid,
    input  logic                        i_rsv_ok,
    // tags and the read address queue
    input  logic                        i_tag_free,
    input  rd_tag_t                     i_tag_pick,
    input  logic                        i_ar_room,
    output logic                        o_issue_valid,
    output issue_t                      o_issue,
    // committed bursts from the commit engine
    input  logic                        i_done_valid,
    output logic                        o_done_ready,
    input  done_t                       i_done,
    output logic                        o_done_applied,
    output done_t                       o_done_applied_data,
    // queues with a packet partly committed
    input  logic       [NUM_QUEUES-1:0] i_open,
    // abandon: state cleared, cells in flight returned
    input  logic                        i_lock,
    input  logic       [NUM_QUEUES-1:0] i_abandon_pend,
    input  logic                        i_abandon_valid,
    input  qid_t                        i_abandon_qid,
    input  logic                        i_abandon_end,
    output logic                        o_abandon_ack,
    output logic       [    INFL_W-1:0] o_abandon_infl,
    output logic                        o_idle,
    output logic                        o_inputs_empty
);

  localparam int unsigned EVT_FIFO_DEPTH = 4;

  typedef enum logic [2:0] {
    G_IDLE,
    G_EVAL,
    G_RSV,
    G_RESP,
    G_ISSUE,
    G_WAIT
  } grant_state_e;

  // input queues for the valid-only events
  logic seg_valid;
  seg_start_t seg_head;
  logic seg_empty;
  logic seg_pop;
  logic written_empty;
  qid_t written_head;
  logic written_pop;
  // these events come far apart, so only an assertion reads the full flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic written_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 0
  logic op_valid;
  qop_e op_kind;
  qid_t op_qid;

  // stage 1
  logic s1_valid_r;
  qop_e s1_kind_r;
  qid_t s1_qid_r;
  dram_blk_t [BLK_AHEAD-1:0] s1_blocks_r;
  done_t s1_done_r;
  rd_tag_t s1_tag_r;
  logic s1_loan_r;
  logic [CELL_CNT_W:0] s1_pool_ordinary_r;
  qstate_t ram_rdata;
  qstate_t cur;
  qstate_t nxt;
  logic wb_valid_r;
  qid_t wb_qid_r;
  qstate_t wb_data_r;

  // cells in H, one table per event side and a bit for the newer one
  cell_cnt_t h_enq_rdata;
  cell_cnt_t h_deq_rdata;
  logic [NUM_QUEUES-1:0] deq_newer_r;
  logic enq_r;
  qid_t enq_qid_r;
  cell_cnt_t enq_cells_r;
  logic deq_r;
  qid_t deq_qid_r;
  cell_cnt_t deq_cells_r;
  cell_cnt_t h_cells;

  // issue decision
  logic [3:0] burst_cells;
  logic can_issue;
  logic below;
  logic fits_ordinary;
  logic may_borrow;
  logic holder_here;
  logic want_loan;
  dram_blk_t issue_blk;

  // work bits and loan
  logic [NUM_QUEUES-1:0] ready_r;
  logic [NUM_QUEUES-1:0] below_r;
  logic upd_valid_r;
  logic upd_set_r;
  logic upd_clear_r;
  qid_t upd_qid_r;
  logic upd_ready_r;
  qid_t sweep_r;
  logic holder_valid_r;
  qid_t holder_qid_r;

  // clear of the tables after reset
  logic init_r;
  qid_t init_qid_r;
  logic state_we;
  qid_t state_waddr;
  qstate_t state_wdata;

  // grant sequence
  grant_state_e gstate_r;
  qid_t gqid_r;
  logic gloan_r;
  logic [3:0] gcells_r;
  logic result_valid_r;
  logic result_used_r;

  // A start of a queue whose abandon is queued waits until that abandon ends, and starts of
  // other queues pass it.
  sht_refill_starts u_starts (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_seg_start_valid(i_seg_start_valid),
      .i_seg_start      (i_seg_start),
      .i_abandon_pend   (i_abandon_pend),
      .i_abandon_end    (i_abandon_end),
      .i_abandon_qid    (i_abandon_qid),
      .o_head_valid     (seg_valid),
      .o_head           (seg_head),
      .i_head_take      (seg_pop),
      .o_empty          (seg_empty),
      .i_lock           (i_lock),
      .i_written_take   (written_pop),
      .i_written_qid    (written_head)
  );

  // block written events
  sht_fifo #(
      .DEPTH(EVT_FIFO_DEPTH),
      .WIDTH(QID_W)
  ) u_written_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_blk_written_valid),
      .i_data (i_blk_written_qid),
      .o_full (written_full),
      .i_pop  (written_pop),
      .o_data (written_head),
      .o_empty(written_empty),
      .o_count()
  );

  // one state operation per cycle, abandon first
  always_comb begin
    op_valid = 1'b0;
    op_kind = QOP_EVAL;
    op_qid = '0;
    seg_pop = 1'b0;
    written_pop = 1'b0;
    o_done_ready = 1'b0;
    o_abandon_ack = 1'b0;
    if (init_r) begin
      op_valid = 1'b0;
    end else if (i_abandon_valid) begin
      op_valid = 1'b1;
      op_kind = QOP_ABANDON;
      op_qid = i_abandon_qid;
      o_abandon_ack = 1'b1;
    end else if (seg_valid) begin
      op_valid = 1'b1;
      op_kind  = QOP_SEG;
      op_qid   = seg_head.qid;
      seg_pop  = 1'b1;
    end else if (!written_empty) begin
      op_valid = 1'b1;
      op_kind = QOP_WRITTEN;
      op_qid = written_head;
      written_pop = 1'b1;
    end else if (i_done_valid) begin
      op_valid = 1'b1;
      op_kind = QOP_DONE;
      op_qid = i_done.qid;
      o_done_ready = 1'b1;
    end else if (gstate_r == G_ISSUE) begin
      op_valid = 1'b1;
      op_kind  = QOP_ISSUE;
      op_qid   = gqid_r;
    end else if (gstate_r == G_EVAL) begin
      op_valid = 1'b1;
      op_kind  = QOP_EVAL;
      op_qid   = gqid_r;
    end
  end

  // only the evaluation of a grant reads the configuration, and always for its own queue
  assign o_qcfg_rd_valid = (gstate_r == G_EVAL);
  assign o_qcfg_rd_qid   = gqid_r;

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(qstate_t))
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_re   (op_valid),
      .i_raddr(op_qid),
      .o_rdata(ram_rdata),
      .i_we   (state_we),
      .i_waddr(state_waddr),
      .i_wdata(state_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_qid_r <= '0;
    end else if (init_r) begin
      init_qid_r <= init_qid_r + 1'b1;
      init_r <= (init_qid_r != qid_t'(NUM_QUEUES - 1));
    end
  end

  // written straight from stage 1, so a read in that cycle is covered by the bypass next cycle
  assign state_we = init_r || (s1_valid_r && s1_kind_r != QOP_EVAL);
  assign state_waddr = init_r ? init_qid_r : s1_qid_r;
  assign state_wdata = init_r ? '0 : nxt;

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CELL_CNT_W)
  ) u_h_enq_ram (
      .i_clk  (i_clk),
      .i_re   (op_valid),
      .i_raddr(op_qid),
      .o_rdata(h_enq_rdata),
      .i_we   (init_r || i_hcnt_valid),
      .i_waddr(init_r ? init_qid_r : i_hcnt_qid),
      .i_wdata(init_r ? '0 : i_hcnt_cells)
  );

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CELL_CNT_W)
  ) u_h_deq_ram (
      .i_clk  (i_clk),
      .i_re   (op_valid),
      .i_raddr(op_qid),
      .o_rdata(h_deq_rdata),
      .i_we   (init_r || i_evt_deq_valid),
      .i_waddr(init_r ? init_qid_r : i_evt_deq.qid),
      .i_wdata(init_r ? '0 : i_evt_deq.h_cells)
  );

  // the queue manager never sends both sides for one queue in a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_newer_r <= '0;
      enq_r <= 1'b0;
      deq_r <= 1'b0;
    end else begin
      if (i_evt_deq_valid) begin
        deq_newer_r[i_evt_deq.qid] <= 1'b1;
      end
      if (i_hcnt_valid) begin
        deq_newer_r[i_hcnt_qid] <= 1'b0;
      end
      enq_r <= i_hcnt_valid;
      deq_r <= i_evt_deq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    enq_qid_r   <= i_hcnt_qid;
    enq_cells_r <= i_hcnt_cells;
    deq_qid_r   <= i_evt_deq.qid;
    deq_cells_r <= i_evt_deq.h_cells;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_kind_r <= op_kind;
    s1_qid_r <= op_qid;
    s1_blocks_r <= seg_head.blocks;
    s1_done_r <= i_done;
    s1_tag_r <= i_tag_pick;
    s1_loan_r <= gloan_r;
    s1_pool_ordinary_r <= {1'b0, i_refill_pool_size} - (CELL_CNT_W + 1)'(LANDING_RESERVE);
  end

  // stage 1: state with the last write-back
  always_comb begin
    cur = (wb_valid_r && wb_qid_r == s1_qid_r) ? wb_data_r : ram_rdata;
    if (enq_r && enq_qid_r == s1_qid_r) begin
      h_cells = enq_cells_r;
    end else if (deq_r && deq_qid_r == s1_qid_r) begin
      h_cells = deq_cells_r;
    end else begin
      h_cells = deq_newer_r[s1_qid_r] ? h_deq_rdata : h_enq_rdata;
    end
  end

  // Next burst of the queue and whether it may go now. The pool size is taken in the cycle of
  // the table read, so a commit completing in that cycle cannot pair the old target with the
  // new pool.
  assign burst_cells = (cur.burst == '0) ? 4'd7 : 4'd8;
  assign issue_blk = (cur.burst == '0) ? cur.ring[cur.ring_head] : cur.cur_blk;
  assign below = ({1'b0, h_cells} + (CELL_CNT_W + 1)'(cur.infl))
      < (CELL_CNT_W + 1)'(i_qcfg.refill_target);
  assign fits_ordinary = !s1_pool_ordinary_r[CELL_CNT_W]
      && (({1'b0, i_refill_used} + (CELL_CNT_W + 1)'(burst_cells)) <= s1_pool_ordinary_r);
  assign holder_here = holder_valid_r && (holder_qid_r == s1_qid_r);
  assign may_borrow = !holder_valid_r && i_open[s1_qid_r] && !s1_pool_ordinary_r[CELL_CNT_W]
      && ({1'b0, i_refill_used} <= s1_pool_ordinary_r) && (cur.bursts == '0);
  assign want_loan = holder_here || (!fits_ordinary && may_borrow);
  assign can_issue = cur.active && (cur.bursts < NB_W'(REFILL_BURSTS_MAX)) && below && i_tag_free
      && i_ar_room && ((cur.burst != '0) || ((cur.ring_count != '0) && (cur.written != '0)))
      && (holder_here ? (cur.bursts == '0) : (fits_ordinary || may_borrow));

  always_comb begin
    nxt = cur;
    o_issue_valid = 1'b0;
    o_issue = '0;
    o_done_applied = 1'b0;
    o_done_applied_data = s1_done_r;
    if (s1_valid_r) begin
      case (s1_kind_r)
        QOP_SEG: begin
          nxt.active = 1'b1;
          nxt.ring = s1_blocks_r;
          nxt.ring_head = '0;
          nxt.ring_count = 3'(BLK_AHEAD);
          nxt.burst = '0;
          nxt.written = '0;
        end
        QOP_WRITTEN: begin
          nxt.written = cur.written + 1'b1;
        end
        QOP_ISSUE: begin
          o_issue_valid = 1'b1;
          o_issue.qid = s1_qid_r;
          o_issue.tag = s1_tag_r;
          o_issue.burst = cur.burst;
          o_issue.blk = issue_blk;
          o_issue.head = (cur.bursts == '0);
          o_issue.prev_tag = cur.tail_tag;
          if (cur.burst == '0) begin
            nxt.ring_head = cur.ring_head + 1'b1;
            nxt.ring_count = cur.ring_count - 1'b1;
            nxt.written = cur.written - 1'b1;
            nxt.cur_blk = issue_blk;
          end
          nxt.burst = cur.burst + 1'b1;
          nxt.bursts = cur.bursts + 1'b1;
          nxt.infl = cur.infl + INFL_W'(burst_cells);
          nxt.tail_tag = s1_tag_r;
        end
        QOP_DONE: begin
          o_done_applied = 1'b1;
          nxt.bursts = cur.bursts - 1'b1;
          nxt.infl = cur.infl - INFL_W'(s1_done_r.cells);
          if (s1_done_r.ahead_valid) begin
            nxt.ring[cur.ring_head+cur.ring_count[1:0]] = s1_done_r.ahead_blk;
            nxt.ring_count = cur.ring_count + 1'b1;
          end
        end
        QOP_ABANDON: begin
          nxt = '0;
        end
        default: begin
        end
      endcase
    end
  end

  assign o_abandon_infl = cur.infl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= s1_valid_r && (s1_kind_r != QOP_EVAL);
    end
  end

  always_ff @(posedge i_clk) begin
    wb_qid_r  <= s1_qid_r;
    wb_data_r <= nxt;
  end

  // Work bits mark blocks ready and H below target, the latter refreshed by launches and a sweep.
  // Stage 1 results reach the bits a cycle later, which at worst costs a grant with no burst.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      upd_set_r   <= 1'b0;
      upd_clear_r <= 1'b0;
    end else begin
      upd_valid_r <= s1_valid_r && (s1_kind_r != QOP_EVAL);
      upd_set_r   <= s1_valid_r && (s1_kind_r == QOP_DONE);
      upd_clear_r <= s1_valid_r && (s1_kind_r == QOP_EVAL) && !below;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_qid_r <= s1_qid_r;
    upd_ready_r <= nxt.active && (nxt.bursts < NB_W'(REFILL_BURSTS_MAX))
        && ((nxt.burst != '0) || ((nxt.ring_count != '0) && (nxt.written != '0)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
      below_r <= '0;
      sweep_r <= '0;
    end else begin
      sweep_r <= sweep_r + 1'b1;
      below_r[sweep_r] <= 1'b1;
      if (i_evt_deq_valid) begin
        below_r[i_evt_deq.qid] <= 1'b1;
      end
      if (upd_valid_r) begin
        ready_r[upd_qid_r] <= upd_ready_r;
      end
      if (upd_set_r) begin
        below_r[upd_qid_r] <= 1'b1;
      end
      if (upd_clear_r) begin
        below_r[upd_qid_r] <= 1'b0;
      end
    end
  end

  assign o_rf_pend = init_r ? '0 : (ready_r & below_r);
  assign o_rf_work = (!init_r && i_tag_free && i_ar_room && !i_lock && gstate_r == G_IDLE) ? (ready_r & below_r) : '0;

  // loan holder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holder_valid_r <= 1'b0;
      holder_qid_r   <= '0;
    end else if (s1_valid_r && s1_kind_r == QOP_ISSUE && s1_loan_r && !holder_valid_r) begin
      holder_valid_r <= 1'b1;
      holder_qid_r   <= s1_qid_r;
    end else if (s1_valid_r && holder_here
        && ((s1_kind_r == QOP_DONE && s1_done_r.eop_seen && !s1_done_r.open_after)
        || s1_kind_r == QOP_ABANDON)) begin
      holder_valid_r <= 1'b0;
    end
  end

  // grant: evaluate, reserve, then issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gstate_r <= G_IDLE;
      result_valid_r <= 1'b0;
      result_used_r <= 1'b0;
    end else begin
      result_valid_r <= 1'b0;
      result_used_r  <= 1'b0;
      case (gstate_r)
        G_IDLE: begin
          if (i_rf_grant_valid) begin
            if (i_lock) begin
              result_valid_r <= 1'b1;
            end else begin
              gstate_r <= G_EVAL;
            end
          end
        end
        G_EVAL: begin
          if (op_valid && op_kind == QOP_EVAL) begin
            gstate_r <= G_WAIT;
          end
        end
        G_WAIT: begin
          if (s1_valid_r && s1_kind_r == QOP_EVAL) begin
            if (can_issue) begin
              gstate_r <= G_RSV;
            end else begin
              gstate_r <= G_IDLE;
              result_valid_r <= 1'b1;
            end
          end else if (s1_valid_r && s1_kind_r == QOP_ISSUE) begin
            gstate_r <= G_IDLE;
            result_valid_r <= 1'b1;
            result_used_r <= 1'b1;
          end
        end
        G_RSV: begin
          if (i_rsv_ready) begin
            gstate_r <= G_RESP;
          end
        end
        G_RESP: begin
          if (i_rsv_resp_valid) begin
            if (i_rsv_ok) begin
              gstate_r <= G_ISSUE;
            end else begin
              gstate_r <= G_IDLE;
              result_valid_r <= 1'b1;
            end
          end
        end
        G_ISSUE: begin
          if (op_valid && op_kind == QOP_ISSUE) begin
            gstate_r <= G_WAIT;
          end
        end
        default: gstate_r <= G_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (gstate_r == G_IDLE && i_rf_grant_valid) begin
      gqid_r <= i_rf_grant_qid;
    end
    if (gstate_r == G_WAIT && s1_valid_r && s1_kind_r == QOP_EVAL) begin
      gloan_r  <= want_loan;
      gcells_r <= burst_cells;
    end
  end

  assign o_rsv_valid = (gstate_r == G_RSV);
  assign o_rsv = '{
          kind: RFE_RESERVE,
          qid: gqid_r,
          iclass: '0,
          cells: burst_cells_t'(gcells_r),
          landed: '0,
          pkts: '0,
          loan: gloan_r,
          big: '0
      };
  assign o_rf_result_valid = result_valid_r;
  assign o_rf_result_used = result_used_r;
  assign o_idle = (gstate_r == G_IDLE) && !i_done_valid && !s1_valid_r && !init_r;
  assign o_inputs_empty = seg_empty && written_empty;

`ifndef SYNTHESIS
  a_written_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_blk_written_valid |-> !written_full)
  else $error("sht_refill_queue: block written lost");
  a_eval_reads_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (op_valid && op_kind == QOP_EVAL) |-> o_qcfg_rd_valid && (o_qcfg_rd_qid == op_qid))
  else $error("sht_refill_queue: evaluation without the table read of its cycle");
  a_grant_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rf_grant_valid |-> gstate_r == G_IDLE)
  else $error("sht_refill_queue: grant while a grant is served");
  a_issue_still_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_kind_r == QOP_ISSUE) |-> cur.active && i_tag_free
      && ((cur.burst != '0) || (cur.ring_count != '0 && cur.written != '0)))
  else $error("sht_refill_queue: issue of a burst that is not ready");
  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_kind_r == QOP_DONE && s1_done_r.ahead_valid) |-> cur.ring_count < 3'(BLK_AHEAD))
  else $error("sht_refill_queue: block ring overflow");
  a_done_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_kind_r == QOP_DONE) |-> cur.bursts != '0 && cur.infl >= INFL_W'(s1_done_r.cells))
  else $error("sht_refill_queue: commit of a queue with nothing in flight");
`endif

endmodule
