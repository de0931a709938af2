module sht_stats
  import sht_pkg::*;
#(
    localparam int unsigned WORD_W = 3
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // packets sent on egress
    input logic       i_pkt_valid,
    input qid_t       i_pkt_qid,
    input pkt_bytes_t i_pkt_bytes,

    // admission decisions and occupancy after a charge
    input logic      i_drop_valid,
    input qid_t      i_drop_qid,
    input logic      i_mark_valid,
    input qid_t      i_mark_qid,
    input logic      i_occ_valid,
    input qid_t      i_occ_qid,
    input cell_cnt_t i_occ_cells,
    input logic      i_rsv_valid,
    input qid_t      i_rsv_qid,
    input cell_cnt_t i_rsv_cells,

    // packets lost with an abandoned dram segment
    input logic      i_seg_drop_valid,
    input qid_t      i_seg_drop_qid,
    input cell_cnt_t i_seg_drop_pkts,

    input cell_cnt_t                                 i_pool_used[NUM_POOLS],
    input logic      [NUM_POOLS-1:0][CELL_CNT_W-1:0] i_pool_size,

    // register window, i_rd_word is address bits 4:2
    input  logic                       i_rd_valid,
    output logic                       o_rd_ready,
    input  qid_t                       i_rd_qid,
    input  logic      [    WORD_W-1:0] i_rd_word,
    input  cell_cnt_t                  i_rd_restart,
    output logic                       o_rd_resp_valid,
    output logic      [APB_DATA_W-1:0] o_rd_data,

    output logic o_watermark,
    output logic o_counter_wrap
);

  localparam int unsigned QID_CNT_W = QID_W + 1;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned DROP_STEP_W = CELL_CNT_W + 1;
  localparam int unsigned SEG_W = QID_W + CELL_CNT_W;
  localparam int unsigned DEFER_DEPTH = 4;

  localparam logic [WORD_W-1:0] WORD_PKTS_LO = 3'd0;
  localparam logic [WORD_W-1:0] WORD_PKTS_HI = 3'd1;
  localparam logic [WORD_W-1:0] WORD_BYTES_LO = 3'd2;
  localparam logic [WORD_W-1:0] WORD_BYTES_HI = 3'd3;
  localparam logic [WORD_W-1:0] WORD_DROPS = 3'd4;
  localparam logic [WORD_W-1:0] WORD_MARKS = 3'd5;
  localparam logic [WORD_W-1:0] WORD_WMARK = 3'd6;

  typedef struct packed {
    qid_t qid;
    cell_cnt_t cells;
  } qcells_t;

  // clear after reset
  logic [QID_CNT_W-1:0] init_count_r;
  logic init_done_r;
  logic clearing;
  qid_t clear_qid;

  // events, registered once
  logic pkt_valid_r;
  qid_t pkt_qid_r;
  pkt_bytes_t pkt_bytes_r;
  logic drop_valid_r;
  qid_t drop_qid_r;
  logic mark_valid_r;
  qid_t mark_qid_r;
  logic occ_valid_r;
  qcells_t occ_r;
  logic rsv_valid_r;
  qcells_t rsv_r;
  logic seg_valid_r;
  qcells_t seg_r;

  // drop updates, admission first and segment losses in its gaps
  logic seg_push;
  logic seg_pop;
  logic seg_full;
  logic seg_empty;
  qcells_t seg_head;
  logic [$clog2(DEFER_DEPTH+1)-1:0] seg_count;
  logic seg_direct;
  logic seg_merge;
  logic drops_valid;
  qid_t drops_qid;
  logic [DROP_STEP_W-1:0] drops_step;
  logic drops_valid_r;
  qid_t drops_qid_r;
  logic [DROP_STEP_W-1:0] drops_step_r;

  // watermarks, one ram for decisions and one for reservations
  logic [1:0] wmark_busy;
  logic [1:0] wmark_rd_valid;
  cell_cnt_t wmark_rd_value[2];

  // register reads
  logic rq_valid_r;
  qid_t rq_qid_r;
  logic [WORD_W-1:0] rq_word_r;
  cell_cnt_t rq_restart_r;
  logic rq_wmark;
  logic rq_count;
  logic rs_valid_r;
  qid_t rs_qid_r;
  logic [WORD_W-1:0] rs_word_r;
  logic [2*HALF_W-1:0] pkts_value;
  logic [2*HALF_W-1:0] bytes_value;
  logic [HALF_W-1:0] drops_value;
  logic [HALF_W-1:0] marks_value;
  logic cap_pkts_valid_r;
  qid_t cap_pkts_qid_r;
  logic [HALF_W-1:0] cap_pkts_hi_r;
  logic cap_bytes_valid_r;
  qid_t cap_bytes_qid_r;
  logic [HALF_W-1:0] cap_bytes_hi_r;
  logic [HALF_W-1:0] rs_data;
  logic resp_valid_r;
  logic [HALF_W-1:0] resp_data_r;
  cell_cnt_t wmark_high;

  // interrupt causes
  logic [3:0] wrap;
  logic wrap_r;
  logic [NUM_POOLS-1:0] pool_full;
  logic [NUM_POOLS-1:0] pool_full_r;
  logic watermark_r;

  // clear
  assign clearing  = !init_done_r;
  assign clear_qid = init_count_r[QID_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r  <= 1'b0;
    end else begin
      if (!init_count_r[QID_W]) begin
        init_count_r <= init_count_r + 1'b1;
      end
      init_done_r <= init_count_r[QID_W];
    end
  end

  assign o_init_done = init_done_r;

  // event registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_valid_r  <= 1'b0;
      drop_valid_r <= 1'b0;
      mark_valid_r <= 1'b0;
      occ_valid_r  <= 1'b0;
      rsv_valid_r  <= 1'b0;
      seg_valid_r  <= 1'b0;
    end else begin
      pkt_valid_r  <= i_pkt_valid && init_done_r;
      drop_valid_r <= i_drop_valid && init_done_r;
      mark_valid_r <= i_mark_valid && init_done_r;
      occ_valid_r  <= i_occ_valid && init_done_r;
      rsv_valid_r  <= i_rsv_valid && init_done_r;
      seg_valid_r  <= i_seg_drop_valid && i_seg_drop_pkts != '0 && init_done_r;
    end
    pkt_qid_r   <= i_pkt_qid;
    pkt_bytes_r <= i_pkt_bytes;
    drop_qid_r  <= i_drop_qid;
    mark_qid_r  <= i_mark_qid;
    occ_r.qid   <= i_occ_qid;
    occ_r.cells <= i_occ_cells;
    rsv_r.qid   <= i_rsv_qid;
    rsv_r.cells <= i_rsv_cells;
    seg_r.qid   <= i_seg_drop_qid;
    seg_r.cells <= i_seg_drop_pkts;
  end

  // segment losses wait while admission drops take the slot, unless one goes to the same queue
  assign seg_direct = seg_valid_r && !drop_valid_r && seg_empty;
  assign seg_push = seg_valid_r && !seg_direct;
  assign seg_merge = !seg_empty && drop_valid_r && seg_head.qid == drop_qid_r;
  assign seg_pop = !seg_empty && (!drop_valid_r || seg_merge);

  sht_fifo #(
      .DEPTH(DEFER_DEPTH),
      .WIDTH(SEG_W)
  ) u_seg_defer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (seg_push),
      .i_data (seg_r),
      .o_full (seg_full),
      .i_pop  (seg_pop),
      .o_data (seg_head),
      .o_empty(seg_empty),
      .o_count(seg_count)
  );

  always_comb begin
    drops_valid = drop_valid_r || seg_pop || seg_direct;
    drops_qid   = drop_qid_r;
    drops_step  = DROP_STEP_W'(drop_valid_r);
    if (seg_direct) begin
      drops_qid  = seg_r.qid;
      drops_step = DROP_STEP_W'(seg_r.cells);
    end else if (seg_pop) begin
      drops_qid  = seg_head.qid;
      drops_step = DROP_STEP_W'(drop_valid_r) + DROP_STEP_W'(seg_head.cells);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_valid_r <= 1'b0;
    end else begin
      drops_valid_r <= drops_valid;
    end
    drops_qid_r  <= drops_qid;
    drops_step_r <= drops_step;
  end

  // counters
  sht_stats_count #(
      .HALVES(2),
      .STEP_W(1)
  ) u_pkts (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clearing),
      .i_clear_qid(clear_qid),
      .i_valid    (pkt_valid_r),
      .i_qid      (pkt_qid_r),
      .i_step     (1'b1),
      .o_wrap     (wrap[0]),
      .i_rd_valid (rq_count),
      .i_rd_qid   (rq_qid_r),
      .o_rd_value (pkts_value)
  );

  sht_stats_count #(
      .HALVES(2),
      .STEP_W(PKT_BYTES_W)
  ) u_bytes (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clearing),
      .i_clear_qid(clear_qid),
      .i_valid    (pkt_valid_r),
      .i_qid      (pkt_qid_r),
      .i_step     (pkt_bytes_r),
      .o_wrap     (wrap[1]),
      .i_rd_valid (rq_count),
      .i_rd_qid   (rq_qid_r),
      .o_rd_value (bytes_value)
  );

  sht_stats_count #(
      .HALVES(1),
      .STEP_W(DROP_STEP_W)
  ) u_drops (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clearing),
      .i_clear_qid(clear_qid),
      .i_valid    (drops_valid_r),
      .i_qid      (drops_qid_r),
      .i_step     (drops_step_r),
      .o_wrap     (wrap[2]),
      .i_rd_valid (rq_count),
      .i_rd_qid   (rq_qid_r),
      .o_rd_value (drops_value)
  );

  sht_stats_count #(
      .HALVES(1),
      .STEP_W(1)
  ) u_marks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clearing),
      .i_clear_qid(clear_qid),
      .i_valid    (mark_valid_r),
      .i_qid      (mark_qid_r),
      .i_step     (1'b1),
      .o_wrap     (wrap[3]),
      .i_rd_valid (rq_count),
      .i_rd_qid   (rq_qid_r),
      .o_rd_value (marks_value)
  );

  // both are read and restarted together, so the register sees the higher one
  sht_stats_wmark u_wmark_dec (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clearing),
      .i_clear_qid (clear_qid),
      .i_occ_valid (occ_valid_r),
      .i_occ_qid   (occ_r.qid),
      .i_occ_cells (occ_r.cells),
      .i_rd_valid  (rq_wmark),
      .i_rd_qid    (rq_qid_r),
      .i_rd_restart(rq_restart_r),
      .o_busy      (wmark_busy[0]),
      .o_rd_valid  (wmark_rd_valid[0]),
      .o_rd_value  (wmark_rd_value[0])
  );

  sht_stats_wmark u_wmark_rsv (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clearing),
      .i_clear_qid (clear_qid),
      .i_occ_valid (rsv_valid_r),
      .i_occ_qid   (rsv_r.qid),
      .i_occ_cells (rsv_r.cells),
      .i_rd_valid  (rq_wmark),
      .i_rd_qid    (rq_qid_r),
      .i_rd_restart(rq_restart_r),
      .o_busy      (wmark_busy[1]),
      .o_rd_valid  (wmark_rd_valid[1]),
      .o_rd_value  (wmark_rd_value[1])
  );

  // register reads: request, ram read, answer
  assign o_rd_ready = init_done_r && !(|wmark_busy) && !rq_wmark;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r <= 1'b0;
      rs_valid_r <= 1'b0;
    end else begin
      rq_valid_r <= i_rd_valid && o_rd_ready;
      rs_valid_r <= rq_count;
    end
    if (i_rd_valid && o_rd_ready) begin
      rq_qid_r <= i_rd_qid;
      rq_word_r <= i_rd_word;
      rq_restart_r <= i_rd_restart;
    end
    if (rq_count) begin
      rs_qid_r  <= rq_qid_r;
      rs_word_r <= rq_word_r;
    end
  end

  assign rq_wmark = rq_valid_r && rq_word_r == WORD_WMARK;
  assign rq_count = rq_valid_r && rq_word_r != WORD_WMARK;

  // a low word captures the high word for the next high read of the same queue
  always_comb begin
    unique case (rs_word_r)
      WORD_PKTS_LO: rs_data = pkts_value[HALF_W-1:0];
      WORD_PKTS_HI: begin
        rs_data = pkts_value[2*HALF_W-1:HALF_W];
        if (cap_pkts_valid_r && cap_pkts_qid_r == rs_qid_r) begin
          rs_data = cap_pkts_hi_r;
        end
      end
      WORD_BYTES_LO: rs_data = bytes_value[HALF_W-1:0];
      WORD_BYTES_HI: begin
        rs_data = bytes_value[2*HALF_W-1:HALF_W];
        if (cap_bytes_valid_r && cap_bytes_qid_r == rs_qid_r) begin
          rs_data = cap_bytes_hi_r;
        end
      end
      WORD_DROPS: rs_data = drops_value;
      WORD_MARKS: rs_data = marks_value;
      default: rs_data = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_pkts_valid_r  <= 1'b0;
      cap_bytes_valid_r <= 1'b0;
      resp_valid_r      <= 1'b0;
    end else begin
      resp_valid_r <= rs_valid_r;
      if (rs_valid_r && rs_word_r == WORD_PKTS_LO) begin
        cap_pkts_valid_r <= 1'b1;
      end else if (rs_valid_r && rs_word_r == WORD_PKTS_HI && cap_pkts_qid_r == rs_qid_r) begin
        cap_pkts_valid_r <= 1'b0;
      end
      if (rs_valid_r && rs_word_r == WORD_BYTES_LO) begin
        cap_bytes_valid_r <= 1'b1;
      end else if (rs_valid_r && rs_word_r == WORD_BYTES_HI && cap_bytes_qid_r == rs_qid_r) begin
        cap_bytes_valid_r <= 1'b0;
      end
    end
    if (rs_valid_r && rs_word_r == WORD_PKTS_LO) begin
      cap_pkts_qid_r <= rs_qid_r;
      cap_pkts_hi_r  <= pkts_value[2*HALF_W-1:HALF_W];
    end
    if (rs_valid_r && rs_word_r == WORD_BYTES_LO) begin
      cap_bytes_qid_r <= rs_qid_r;
      cap_bytes_hi_r  <= bytes_value[2*HALF_W-1:HALF_W];
    end
    if (rs_valid_r) begin
      resp_data_r <= rs_data;
    end
  end

  assign wmark_high = (wmark_rd_value[1] > wmark_rd_value[0]) ? wmark_rd_value[1] :
      wmark_rd_value[0];
  assign o_rd_resp_valid = resp_valid_r || wmark_rd_valid[0];
  assign o_rd_data = wmark_rd_valid[0] ? APB_DATA_W'(wmark_high) : resp_data_r;

  // interrupt causes
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    assign pool_full[p] = i_pool_used[p] >= i_pool_size[p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrap_r <= 1'b0;
      pool_full_r <= '0;
      watermark_r <= 1'b0;
    end else begin
      wrap_r <= |wrap;
      pool_full_r <= pool_full;
      watermark_r <= |(pool_full & ~pool_full_r);
    end
  end

  assign o_counter_wrap = wrap_r;
  assign o_watermark = watermark_r;

`ifndef SYNTHESIS
  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_drop_valid && i_mark_valid))
  else $error("sht_stats: drop and mark in one cycle");
  a_no_event_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_pkt_valid && !i_drop_valid && !i_mark_valid && !i_occ_valid
      && !i_rsv_valid && !i_seg_drop_valid)
  else $error("sht_stats: event before the counters are cleared");
  a_seg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_push |-> !seg_full)
  else $error("sht_stats: segment drops deferred past the queue depth");
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(resp_valid_r && wmark_rd_valid[0]));
  a_watermarks_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wmark_rd_valid[0] == wmark_rd_valid[1]);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_answer_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rd_valid && o_rd_ready |-> ##3 o_rd_resp_valid);
  a_init_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $rose(
      init_done_r
  ) |-> $past(
      init_count_r
  ) == QID_CNT_W'(NUM_QUEUES));
`endif

  // the deferral state and the second answer flag are read by assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{seg_count, seg_full, wmark_rd_valid[1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
