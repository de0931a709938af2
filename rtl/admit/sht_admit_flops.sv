module sht_admit_flops
  import sht_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic         [NUM_ICLASS-1:0] i_lossless,
    input  iclass_cfg_t                   i_iclass_cfg   [NUM_ICLASS],
    input  logic                          i_chg_valid,
    input  charge_e                       i_chg_charge,
    input  logic         [NUM_ICLASS-1:0] i_chg_class_hit,
    input  pool_t                         i_chg_pool,
    input  pkt_cells_t                    i_chg_cells,
    input  logic                          i_rel_valid,
    input  adm_rel_t                      i_rel,
    input  logic                          i_spill_valid,
    input  spill_rel_t                    i_spill,
    input  logic         [NUM_ICLASS-1:0] i_rel_class_hit,
    input  logic         [NUM_ICLASS-1:0] i_cls_class_hit,
    input  pkt_cells_t                    i_cls_cells,
    input  logic         [ PKT_CELLS_W:0] i_pair_cells,
    input  logic                          i_refill_valid,
    input  logic                          i_refill_grow,
    input  cell_cnt_t                     i_refill_cells,
    input  burst_cells_t                  i_commit_pkts,
    output cell_cnt_t                     o_pool_used    [ NUM_POOLS],
    output cell_cnt_t                     o_refill_used,
    output cell_cnt_t                     o_desc_used,
    output cell_cnt_t                     o_shared_used  [NUM_ICLASS],
    output cell_cnt_t                     o_hdrm_used    [NUM_ICLASS],
    output logic         [NUM_ICLASS-1:0] o_xoff
);

  // a class can release two packets in one cycle
  localparam int unsigned LOW_W = PKT_CELLS_W + 1;

  cell_cnt_t pool_r[NUM_POOLS];
  cell_cnt_t pool_nxt[NUM_POOLS];
  cell_cnt_t refill_r;
  cell_cnt_t refill_nxt;
  cell_cnt_t desc_r;
  cell_cnt_t desc_nxt;
  cell_cnt_t desc_up;
  cell_cnt_t shared_r[NUM_ICLASS];
  cell_cnt_t shared_nxt[NUM_ICLASS];
  cell_cnt_t hdrm_r[NUM_ICLASS];
  cell_cnt_t hdrm_nxt[NUM_ICLASS];
  logic [NUM_ICLASS-1:0] xoff_r;
  logic [NUM_ICLASS-1:0] xoff_nxt;
  logic [NUM_ICLASS-1:0] lossless;
  cell_cnt_t chg_cells;
  cell_cnt_t rel_cells;
  logic [NUM_ICLASS-1:0] class_release;
  logic [LOW_W-1:0] class_cells[NUM_ICLASS];

  assign chg_cells = CELL_CNT_W'(i_chg_cells);
  assign rel_cells = CELL_CNT_W'(i_rel.cells);
  assign lossless  = i_lossless;

  // pools, refill pool and descriptors; a spill pop leaves its pool to the read release
  logic [NUM_POOLS-1:0] rel_pool_hit;
  cell_cnt_t pool_sub[NUM_POOLS];

  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      rel_pool_hit[p] = i_rel_valid && !i_rel.spill && i_rel.charge == CHG_POOL
          && i_rel.pool == pool_t'(p);
      pool_sub[p] = '0;
      if (rel_pool_hit[p]) begin
        pool_sub[p] = rel_cells;
      end else if (i_spill_valid) begin
        pool_sub[p] = CELL_CNT_W'(i_spill.pool_cells[p]);
      end
      pool_nxt[p] = pool_r[p] - pool_sub[p];
      if (i_chg_valid && i_chg_charge == CHG_POOL && i_chg_pool == pool_t'(p)) begin
        pool_nxt[p] = pool_nxt[p] + chg_cells;
      end
    end

    // a release and a refill event never apply in the same cycle
    refill_nxt = refill_r;
    if (i_rel_valid && i_rel.charge == CHG_REFILL) begin
      refill_nxt = refill_r - rel_cells;
    end else if (i_refill_valid && i_refill_grow) begin
      refill_nxt = refill_r + i_refill_cells;
    end else if (i_refill_valid) begin
      refill_nxt = refill_r - i_refill_cells;
    end

    // packets appended by a refill commit come with no release
    desc_up  = CELL_CNT_W'(i_commit_pkts) + CELL_CNT_W'(i_chg_valid);
    desc_nxt = desc_r + desc_up;
    if (i_rel_valid && i_rel.desc) begin
      desc_nxt = desc_r + desc_up - 1'b1;
    end
  end

  // cells released per class, from either source or both
  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      class_release[k] = i_rel_class_hit[k] || i_cls_class_hit[k];
      if (i_rel_class_hit[k] && i_cls_class_hit[k]) begin
        class_cells[k] = i_pair_cells;
      end else if (i_rel_class_hit[k]) begin
        class_cells[k] = LOW_W'(i_rel.cells);
      end else begin
        class_cells[k] = LOW_W'(i_cls_cells);
      end
    end
  end

  // ingress classes, released headroom first
  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      logic charge_here;
      logic release_here;
      logic hdrm_covers;
      logic [LOW_W-1:0] hdrm_part;
      logic [LOW_W-1:0] shared_part;

      charge_here = i_chg_class_hit[k];
      release_here = class_release[k];
      hdrm_covers = (hdrm_r[k][CELL_CNT_W-1:LOW_W] != '0) ||
          (hdrm_r[k][LOW_W-1:0] >= class_cells[k]);
      hdrm_part = hdrm_covers ? class_cells[k] : hdrm_r[k][LOW_W-1:0];
      shared_part = hdrm_covers ? '0 : class_cells[k] - hdrm_r[k][LOW_W-1:0];

      hdrm_nxt[k] = hdrm_r[k];
      shared_nxt[k] = shared_r[k];
      if (charge_here && i_chg_charge == CHG_HDRM) begin
        hdrm_nxt[k] = hdrm_nxt[k] + chg_cells;
      end
      if (charge_here && i_chg_charge != CHG_HDRM) begin
        shared_nxt[k] = shared_nxt[k] + chg_cells;
      end
      if (release_here) begin
        hdrm_nxt[k]   = hdrm_nxt[k] - CELL_CNT_W'(hdrm_part);
        shared_nxt[k] = shared_nxt[k] - CELL_CNT_W'(shared_part);
      end
    end
  end

  // xoff with xon hysteresis, one cycle after the count
  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      logic above_xoff;
      logic below_xon;
      above_xoff  = shared_r[k] >= CELL_CNT_W'(i_iclass_cfg[k].xoff);
      below_xon   = shared_r[k] < CELL_CNT_W'(i_iclass_cfg[k].xon);
      xoff_nxt[k] = lossless[k] && (above_xoff || (xoff_r[k] && !below_xon));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        pool_r[p] <= '0;
      end
      for (int k = 0; k < NUM_ICLASS; k++) begin
        shared_r[k] <= '0;
        hdrm_r[k]   <= '0;
      end
      refill_r <= '0;
      desc_r   <= '0;
      xoff_r   <= '0;
    end else begin
      pool_r   <= pool_nxt;
      shared_r <= shared_nxt;
      hdrm_r   <= hdrm_nxt;
      refill_r <= refill_nxt;
      desc_r   <= desc_nxt;
      xoff_r   <= xoff_nxt;
    end
  end

  logic unused_rel;
  assign unused_rel = ^{i_rel.qid, i_rel.iclass, i_rel.class_release, i_rel.lossless, i_spill.qid,
      i_spill.cells, i_spill.min_cells};

  assign o_pool_used = pool_r;
  assign o_refill_used = refill_r;
  assign o_desc_used = desc_r;
  assign o_shared_used = shared_r;
  assign o_hdrm_used = hdrm_r;
  assign o_xoff = xoff_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool_check
    a_pool_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (rel_pool_hit[p] || i_spill_valid) |-> pool_r[p] >= pool_sub[p])
    else $error("sht_admit_flops: pool %0d released below zero", p);
  end

  for (genvar k = 0; k < NUM_ICLASS; k++) begin : g_class_check
    a_class_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        class_release[k] |-> CELL_CNT_W'(shared_r[k]) + hdrm_r[k] >= CELL_CNT_W'(class_cells[k]))
    else $error("sht_admit_flops: class %0d released below zero", k);
    a_class_pair_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rel_class_hit[k] && i_cls_class_hit[k] |->
        i_pair_cells == LOW_W'(i_rel.cells) + LOW_W'(i_cls_cells))
    else $error("sht_admit_flops: class %0d released a wrong sum", k);
    // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
    // and $past(i_rst_n) one that looks back to that edge
    a_xoff_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
        i_rst_n
    ) && lossless[k] && shared_r[k] >= CELL_CNT_W'(i_iclass_cfg[k].xoff) && $stable(
        lossless[k]
    ) |=> xoff_r[k]);
    a_xoff_lossy_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
        i_rst_n
    ) && !$past(
        lossless[k]
    ) |-> !xoff_r[k]);
  end

  a_one_class_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_chg_class_hit
  ) && (i_chg_class_hit == '0 || i_chg_valid));
  a_one_class_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_rel_class_hit
  ) && (i_rel_class_hit == '0 || i_rel_valid) && $onehot0(
      i_cls_class_hit
  ));
  a_refill_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid && i_rel.charge == CHG_REFILL |-> refill_r >= rel_cells);
  a_desc_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid && i_rel.desc && !i_chg_valid |-> desc_r != '0);
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rel_valid && i_spill_valid));
  a_refill_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rel_valid && i_refill_valid) && (i_commit_pkts == '0 || i_refill_valid));
  a_desc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_r <= CELL_CNT_W'(NUM_DESC));
`endif

endmodule
