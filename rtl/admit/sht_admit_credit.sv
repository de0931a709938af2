module sht_admit_credit
  import sht_pkg::*;
  import sht_admit_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_init_done,
    input cell_cnt_t i_refill_pool_size,
    input cell_cnt_t i_refill_used,

    // releases and refill events
    input  logic       i_rel_launch_valid,
    input  adm_rel_t   i_rel_launch,
    input  logic       i_cls_rel_valid,
    input  cls_rel_t   i_cls_rel,
    input  logic       i_rel_misc_valid,
    input  adm_rel_t   i_rel_misc,
    output logic       o_rel_misc_ready,
    input  logic       i_rel_spill_valid,
    input  spill_rel_t i_rel_spill,
    output logic       o_rel_spill_ready,
    input  logic       i_rfe_valid,
    output logic       o_rfe_ready,
    input  rf_evt_t    i_rfe,
    output logic       o_rsv_resp_valid,
    output logic       o_rsv_grant,

    // change of the per-queue credit word, in its first cycle
    output logic       o_op_valid,
    output credit_op_t o_op,

    // the change applied one cycle later to the flop counters
    output logic                          o_rel_valid,
    output adm_rel_t                      o_rel,
    output logic                          o_spill_valid,
    output spill_rel_t                    o_spill,
    output logic         [NUM_ICLASS-1:0] o_rel_class_hit,
    output logic         [NUM_ICLASS-1:0] o_cls_class_hit,
    output pkt_cells_t                    o_cls_cells,
    output logic         [ PKT_CELLS_W:0] o_pair_cells,
    output logic                          o_rfe_valid,
    output rf_evt_t                       o_rfe,
    output logic                          o_refill_valid,
    output logic                          o_refill_grow,
    output cell_cnt_t                     o_refill_cells,
    output burst_cells_t                  o_commit_pkts
);

  logic rel_valid;
  logic misc_take;
  logic spill_take;
  logic spill_apply_valid_r;
  spill_rel_t spill_apply_r;
  adm_rel_t rel_pick;
  logic rel_apply_valid_r;
  adm_rel_t rel_apply_r;
  logic [NUM_ICLASS-1:0] rel_class_hit_r;
  logic [NUM_ICLASS-1:0] rel_class_hit_nxt;
  logic [NUM_ICLASS-1:0] cls_class_hit_r;
  logic [NUM_ICLASS-1:0] cls_class_hit_nxt;
  pkt_cells_t cls_cells_r;
  logic [PKT_CELLS_W:0] pair_cells_r;
  logic rfe_take;
  logic rfe_valid_r;
  rf_evt_t rfe_r;
  cell_cnt_t rsv_pool_r;
  thr_t rsv_need_r;
  thr_t rsv_need_nxt;
  thr_t rsv_room;
  logic rsv_grant;
  logic op_valid;
  credit_op_t op;
  logic refill_valid;
  logic refill_grow;
  cell_cnt_t refill_cells;
  burst_cells_t commit_pkts;

  // launch releases first, then the spill engine's read releases, refill events and corrections
  assign o_rel_spill_ready = i_init_done && i_rst_n && !i_rel_launch_valid;
  assign spill_take = i_rel_spill_valid && o_rel_spill_ready;
  assign o_rfe_ready = i_init_done && i_rst_n && !i_rel_launch_valid && !i_rel_spill_valid;
  assign rfe_take = i_rfe_valid && o_rfe_ready;
  assign o_rel_misc_ready = i_init_done && i_rst_n && !i_rel_launch_valid && !i_rel_spill_valid
      && !i_rfe_valid;
  assign misc_take = i_rel_misc_valid && o_rel_misc_ready;
  assign rel_valid = i_rel_launch_valid || misc_take;
  assign rel_pick = i_rel_launch_valid ? i_rel_launch : i_rel_misc;

  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      rel_class_hit_nxt[k] = rel_valid && rel_pick.class_release && rel_pick.iclass == iclass_t'(k);
      cls_class_hit_nxt[k] = i_cls_rel_valid && i_cls_rel.iclass == iclass_t'(k);
    end
  end

  always_comb begin
    op = '0;
    if (rel_valid) begin
      // a spill pop moves the copy to dram and leaves its cells to the read release
      op.qid = rel_pick.qid;
      op.cells = rel_pick.spill ? '0 : CELL_CNT_W'(rel_pick.cells);
      op.min_cells = (rel_pick.charge == CHG_MIN && !rel_pick.spill) ?
          CELL_CNT_W'(rel_pick.cells) : '0;
      op.dram_cells = rel_pick.spill ? CELL_CNT_W'(rel_pick.cells) : '0;
    end else if (i_rel_spill_valid) begin
      op.qid = i_rel_spill.qid;
      op.cells = CELL_CNT_W'(i_rel_spill.cells);
      op.min_cells = CELL_CNT_W'(i_rel_spill.min_cells);
    end else begin
      op.qid   = i_rfe.qid;
      op.cells = CELL_CNT_W'(i_rfe.cells);
      unique case (i_rfe.kind)
        RFE_RESERVE: op.reserve = 1'b1;
        RFE_COMMIT: begin
          op.dram_sub   = 1'b1;
          op.dram_cells = CELL_CNT_W'(i_rfe.landed);
        end
        RFE_ABANDON: begin
          op.cells = i_rfe.big;
          op.dram_clear = 1'b1;
        end
        default: op.cells = '0;
      endcase
    end
  end

  assign op_valid = rel_valid || spill_take || (rfe_take && i_rfe.kind != RFE_CLASS);

  // cells a reservation needs, with or without the landing reserve
  assign rsv_need_nxt = i_rfe.loan ? thr_t'(i_rfe.cells) : thr_t'(i_rfe.cells) + thr_t'(LANDING_RESERVE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_apply_valid_r <= 1'b0;
      spill_apply_valid_r <= 1'b0;
      rel_class_hit_r <= '0;
      cls_class_hit_r <= '0;
      rfe_valid_r <= 1'b0;
    end else begin
      rel_apply_valid_r <= rel_valid;
      spill_apply_valid_r <= spill_take;
      rel_class_hit_r <= rel_class_hit_nxt;
      cls_class_hit_r <= cls_class_hit_nxt;
      rfe_valid_r <= rfe_take;
    end
    if (rel_valid) begin
      rel_apply_r <= rel_pick;
    end
    if (spill_take) begin
      spill_apply_r <= i_rel_spill;
    end

    // two releases of one class are summed here, ahead of the headroom split
    if (i_cls_rel_valid) begin
      cls_cells_r  <= i_cls_rel.cells;
      pair_cells_r <= (PKT_CELLS_W + 1)'(rel_pick.cells) + (PKT_CELLS_W + 1)'(i_cls_rel.cells);
    end
    if (rfe_take) begin
      rfe_r <= i_rfe;
      rsv_pool_r <= i_refill_pool_size;
      rsv_need_r <= rsv_need_nxt;
    end
  end

  // A reservation is answered in the cycle it is applied. The pool size is registered with the
  // event and the subtraction is done here, to keep it off the input path.
  assign rsv_room = thr_t'(rsv_pool_r) - thr_t'(i_refill_used) - rsv_need_r;
  assign rsv_grant = rfe_valid_r && rfe_r.kind == RFE_RESERVE && !rsv_room[THR_W-1];
  assign o_rsv_resp_valid = rfe_valid_r && rfe_r.kind == RFE_RESERVE;

  // refill pool and descriptor changes of the applied event
  always_comb begin
    refill_valid = 1'b0;
    refill_grow  = 1'b0;
    refill_cells = CELL_CNT_W'(rfe_r.cells);
    commit_pkts  = '0;
    if (rfe_valid_r) begin
      unique case (rfe_r.kind)
        RFE_RESERVE: begin
          refill_valid = rsv_grant;
          refill_grow  = 1'b1;
        end
        RFE_COMMIT: begin
          refill_valid = 1'b1;
          commit_pkts  = rfe_r.pkts;
        end
        RFE_ABANDON: begin
          refill_valid = 1'b1;
          refill_cells = rfe_r.big;
        end
        default: refill_valid = 1'b0;
      endcase
    end
  end


  assign o_rsv_grant = rsv_grant;
  assign o_op_valid = op_valid;
  assign o_op = op;
  assign o_rel_valid = rel_apply_valid_r;
  assign o_rel = rel_apply_r;
  assign o_spill_valid = spill_apply_valid_r;
  assign o_spill = spill_apply_r;
  assign o_rel_class_hit = rel_class_hit_r;
  assign o_cls_class_hit = cls_class_hit_r;
  assign o_cls_cells = cls_cells_r;
  assign o_pair_cells = pair_cells_r;
  assign o_rfe_valid = rfe_valid_r;
  assign o_rfe = rfe_r;
  assign o_refill_valid = refill_valid;
  assign o_refill_grow = refill_grow;
  assign o_refill_cells = refill_cells;
  assign o_commit_pkts = commit_pkts;

`ifndef SYNTHESIS
  // A release is written to the credit RAMs and flops one cycle after
  // i_rel_launch_valid, so every decision accepted two cycles after it sees it.
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_release_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rel_launch_valid |=> o_rel_valid && o_rel == $past(
      i_rel_launch
  ));
  a_class_release_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_cls_rel_valid |=> o_cls_class_hit == (NUM_ICLASS'(1) << $past(
      i_cls_rel.iclass
  )) && o_cls_cells == $past(
      i_cls_rel.cells
  ));
  a_rfe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rfe_valid && !o_rfe_ready |=> i_rfe_valid && $stable(
      i_rfe
  ));
  a_rfe_not_with_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rfe_take && i_rel_launch_valid));
  a_one_credit_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_rel_launch_valid, spill_take, rfe_take, misc_take}
  ));
  a_spill_read_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && spill_take |=> o_spill_valid && o_spill == $past(
      i_rel_spill
  ));
  a_spill_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rel_spill_valid && !o_rel_spill_ready |=> i_rel_spill_valid && $stable(
      i_rel_spill
  ));
  a_rsv_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && rfe_take && i_rfe.kind == RFE_RESERVE |=> o_rsv_resp_valid);
  a_refill_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsv_grant |-> 18'(i_refill_used) + 18'(o_rfe.cells) <= 18'(i_refill_pool_size))
  else $error("sht_admit_credit: refill reservation takes R above the pool");
  a_refill_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_refill_valid && !o_refill_grow |-> i_refill_used >= o_refill_cells)
  else $error("sht_admit_credit: refill pool released below zero");
`endif

endmodule
