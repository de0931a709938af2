module sht_admit_dram
  import sht_pkg::*;
  import sht_admit_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_pop_valid,
    input  iclass_t   i_pop_iclass,
    input  cell_cnt_t i_pop_cells,
    input  logic      i_class_valid,
    input  iclass_t   i_class_iclass,
    input  cell_cnt_t i_class_cells,
    input  logic      i_commit_valid,
    input  cell_cnt_t i_commit_cells,
    input  logic      i_abandon_valid,
    input  dram_cnt_t i_abandon_cells,
    output cell_cnt_t o_dram_cells_class[NUM_ICLASS],
    output dram_cnt_t o_dram_total,
    output logic      o_dram_lost,
    output logic      o_dram_lost_set
);

  dram_cnt_t class_r[NUM_ICLASS];
  dram_cnt_t class_nxt[NUM_ICLASS];
  dram_cnt_t total_r;
  dram_cnt_t total_nxt;
  dram_cnt_t total_up;
  dram_cnt_t total_down;
  dram_cnt_t total_taken;
  dram_cnt_t pop_cells;
  dram_cnt_t class_cells;
  logic lost_r;
  logic lost_nxt;
  logic lost_clear;

  assign pop_cells   = DRAM_CNT_W'(i_pop_cells);
  assign class_cells = DRAM_CNT_W'(i_class_cells);

  // total over queues
  always_comb begin
    total_taken = '0;
    if (i_commit_valid) begin
      total_taken = DRAM_CNT_W'(i_commit_cells);
    end else if (i_abandon_valid) begin
      total_taken = i_abandon_cells;
    end
  end

  assign total_up   = total_r + pop_cells;
  assign total_down = total_r - total_taken;
  assign total_nxt  = i_pop_valid ? total_up : total_down;

  // lost until every queue count is back at zero
  assign lost_clear = lost_r && total_r == '0;
  assign lost_nxt   = i_abandon_valid || (lost_r && !lost_clear);

  // classes, cleared with the lost flag because an abandon leaves them unknown
  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      dram_cnt_t base;
      base = lost_clear ? '0 : class_r[k];
      class_nxt[k] = base;
      if (i_pop_valid && i_pop_iclass == iclass_t'(k)) begin
        class_nxt[k] = base + pop_cells;
      end else if (i_class_valid && i_class_iclass == iclass_t'(k)) begin
        class_nxt[k] = (base >= class_cells) ? base - class_cells : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_ICLASS; k++) begin
        class_r[k] <= '0;
      end
      total_r <= '0;
      lost_r  <= 1'b0;
    end else begin
      class_r <= class_nxt;
      total_r <= total_nxt;
      lost_r  <= lost_nxt;
    end
  end

  // 17-bit view for the commit wait, saturated
  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      o_dram_cells_class[k] = (class_r[k][DRAM_CNT_W-1:CELL_CNT_W] != '0) ? '1 :
          class_r[k][CELL_CNT_W-1:0];
    end
  end

  assign o_dram_total = total_r;
  assign o_dram_lost = lost_r;
  assign o_dram_lost_set = i_abandon_valid;

`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_pop_valid, i_class_valid, i_commit_valid, i_abandon_valid}
  ));
  a_total_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_commit_valid || i_abandon_valid) |-> total_r >= total_taken)
  else $error("sht_admit_dram: total dram cells below zero");
  a_total_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> total_up >= total_r);

  // after an abandon the class counts are not trusted, and a late class release
  // is clamped at zero
  for (genvar k = 0; k < NUM_ICLASS; k++) begin : g_class_check
    a_class_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_class_valid && i_class_iclass == iclass_t'(k) && !lost_r |-> class_r[k] >= class_cells)
    else $error("sht_admit_dram: class %0d dram count below zero", k);
  end
`endif

endmodule
