module sht_admit_wred
  import sht_pkg::*;
  import sht_admit_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_s1_load,
    input  logic             i_s2_load,
    input  wred_cfg_t        i_cfg,
    input  logic             i_enable,
    input  cell_cnt_t        i_charge,
    input  cell_cnt_t        i_credit,
    input  cell_cnt_t        i_occupancy,
    input  nsum_t            i_cells_next,
    input  nsum_t            i_cells_next2,
    input  nsum_set_t        i_sum_ahead,
    input  logic      [15:0] i_lfsr,
    input  logic             i_hit_older,
    input  logic             i_hit_younger,
    output logic             o_hit
);

  localparam logic [15:0] LFSR_MAX = 16'hFFFF;

  // stage 1
  thr_set_t s1_thr_low;
  thr_set_t s1_thr_high;
  cell_cnt_t s1_diff;
  logic signed [WRED_X_W-1:0] s1_x;
  logic [WRED_P_W-1:0] s1_slope_n1;
  logic [WRED_P_W-1:0] s1_slope_n2;

  // stage 2
  logic s2_enable_r;
  logic [15:0] s2_lfsr_r;
  cell_cnt_t s2_occupancy_r;
  thr_set_t s2_thr_low_r;
  thr_set_t s2_thr_high_r;
  logic signed [WRED_X_W-1:0] s2_x_r;
  logic [15:0] s2_slope_r;
  logic [WRED_P_W-1:0] s2_slope_n1_r;
  logic [WRED_P_W-1:0] s2_slope_n2_r;
  logic [NUM_HYP-1:0] s2_low;
  logic [NUM_HYP-1:0] s2_high;
  wred_p_t s2_product_lo;
  wred_p_t s2_product_hi;
  wred_p_t s2_older;
  wred_p_t s2_lfsr_plus;
  wred_p_t s2_offset[NUM_HYP];

  // stage 3
  logic s3_enable_r;
  logic [15:0] s3_lfsr_r;
  logic [NUM_HYP-1:0] s3_low_r;
  logic [NUM_HYP-1:0] s3_high_r;
  wred_p_t s3_product_lo_r;
  wred_p_t s3_product_hi_r;
  wred_p_t s3_offset_r[NUM_HYP];
  logic s3_above;

  // band edges for each outcome ahead
  always_comb begin
    for (int h2 = 0; h2 < NUM_HYP; h2++) begin
      for (int h1 = 0; h1 < NUM_HYP; h1++) begin
        s1_thr_low[h2][h1]  = thr_t'(i_cfg.min_th) - thr_t'(i_sum_ahead[h2][h1]);
        s1_thr_high[h2][h1] = thr_t'(i_cfg.max_th) - thr_t'(1) - thr_t'(i_sum_ahead[h2][h1]);
      end
    end
  end

  // The test is (occ - min_th) * slope > lfsr, with the cells of the two
  // decisions ahead added later as n * slope. The product only counts inside
  // min_th < occ < max_th, where the 17-bit difference read as signed is
  // exact, so the band edges are compared on their own.
  assign s1_diff = i_charge - i_credit - CELL_CNT_W'(i_cfg.min_th);
  assign s1_x = WRED_X_W'($signed(s1_diff));
  assign s1_slope_n1 = WRED_P_W'(i_cells_next) * WRED_P_W'(i_cfg.slope);
  assign s1_slope_n2 = WRED_P_W'(i_cells_next2) * WRED_P_W'(i_cfg.slope);

  always_ff @(posedge i_clk) begin
    if (i_s1_load) begin
      s2_enable_r <= i_enable;
      s2_lfsr_r <= i_lfsr;
      s2_occupancy_r <= i_occupancy;
      s2_thr_low_r <= s1_thr_low;
      s2_thr_high_r <= s1_thr_high;
      s2_x_r <= s1_x;
      s2_slope_r <= i_cfg.slope;
      s2_slope_n1_r <= s1_slope_n1;
      s2_slope_n2_r <= s1_slope_n2;
    end
  end

  function automatic logic at_most(cell_cnt_t value, thr_t limit);
    return $signed({{(THR_W - CELL_CNT_W) {1'b0}}, value}) <= limit;
  endfunction

  always_comb begin
    for (int h1 = 0; h1 < NUM_HYP; h1++) begin
      s2_low[h1]  = at_most(s2_occupancy_r, s2_thr_low_r[i_hit_older][h1]);
      s2_high[h1] = !at_most(s2_occupancy_r, s2_thr_high_r[i_hit_older][h1]);
    end
  end

  // multiply split in two byte halves of the slope
  assign s2_product_lo = wred_p_t'(s2_x_r) * wred_p_t'({1'b0, s2_slope_r[7:0]});
  assign s2_product_hi = wred_p_t'(s2_x_r) * wred_p_t'({1'b0, s2_slope_r[15:8]});
  assign s2_older = i_hit_older ? wred_p_t'(s2_slope_n2_r) : '0;
  assign s2_lfsr_plus = wred_p_t'({1'b0, s2_lfsr_r}) + wred_p_t'(1);
  assign s2_offset[0] = s2_older - s2_lfsr_plus;
  assign s2_offset[1] = s2_older + wred_p_t'(s2_slope_n1_r) - s2_lfsr_plus;

  always_ff @(posedge i_clk) begin
    if (i_s2_load) begin
      s3_enable_r <= s2_enable_r;
      s3_lfsr_r <= s2_lfsr_r;
      s3_low_r <= s2_low;
      s3_high_r <= s2_high;
      s3_product_lo_r <= s2_product_lo;
      s3_product_hi_r <= s2_product_hi;
      s3_offset_r <= s2_offset;
    end
  end

  // lfsr < prob
  assign s3_above = (s3_product_lo_r + (s3_product_hi_r <<< 8) + s3_offset_r[i_hit_younger]) >= 0;
  assign o_hit = s3_enable_r && !s3_low_r[i_hit_younger] &&
      (s3_high_r[i_hit_younger] || (s3_above && s3_lfsr_r != LFSR_MAX));

`ifndef SYNTHESIS
  a_split_product :
  assert property (@(posedge i_clk) i_s2_load |=>
      s3_product_lo_r + (s3_product_hi_r <<< 8) ==
      $past(
      wred_p_t'(s2_x_r) * wred_p_t'({1'b0, s2_slope_r})
  ));
`endif

endmodule
