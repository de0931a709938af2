module sht_admit_limits
  import sht_pkg::*;
  import sht_admit_pkg::*;
(
    input  logic                         i_lossless,
    input  logic        [CELL_CNT_W-1:0] i_desc_reserve,
    input  qcfg_t                        i_qcfg,
    input  iclass_cfg_t                  i_icfg,
    input  cell_cnt_t                    i_pool_size,
    input  pkt_cells_t                   i_cells,
    input  nsum_t                        i_cells_next,
    input  nsum_t                        i_cells_next2,
    input  nsum_set_t                    i_sum_ahead,
    input  nsum_set_t                    i_sum_with,
    output thr_set_t                     o_thr_min,
    output thr_set_t                     o_thr_lim,
    output thr_set_t                     o_thr_pool,
    output thr_set_t                     o_thr_xoff,
    output thr_set_t                     o_thr_hdrm,
    output thr_set_t                     o_thr_desc,
    output thr_set_t                     o_thr_spill,
    output logic                         o_alpha_neg,
    output logic        [     ALPHA_W:0] o_shift,
    output dyn_t                         o_dyn_base    [2*NUM_HYP],
    output dyn_t                         o_dyn_e1      [2*NUM_HYP]
);

  localparam int unsigned SHIFT_W = ALPHA_W + 1;

  // limits for every outcome of the two decisions ahead
  always_comb begin
    thr_t res;
    res = i_lossless ? '0 : thr_t'(i_desc_reserve);
    for (int h2 = 0; h2 < NUM_HYP; h2++) begin
      for (int h1 = 0; h1 < NUM_HYP; h1++) begin
        o_thr_min[h2][h1]   = thr_t'(i_qcfg.min_cells) - thr_t'(1) - thr_t'(i_sum_ahead[h2][h1]);
        o_thr_lim[h2][h1]   = thr_t'(i_qcfg.limit_cells) - thr_t'(i_sum_with[h2][h1]);
        o_thr_pool[h2][h1]  = thr_t'(i_pool_size) - thr_t'(i_sum_with[h2][h1]);
        o_thr_xoff[h2][h1]  = thr_t'(i_icfg.xoff) - thr_t'(1) - thr_t'(i_sum_ahead[h2][h1]);
        o_thr_hdrm[h2][h1]  = thr_t'(i_icfg.headroom) - thr_t'(i_sum_with[h2][h1]);
        o_thr_desc[h2][h1]  = thr_t'(NUM_DESC - 1 - h2 - h1) - res;
        o_thr_spill[h2][h1] = thr_t'(i_qcfg.spill_th) - thr_t'(i_sum_with[h2][h1]);
      end
    end
  end


  // The dynamic threshold is tested as one linear compare, with no shift of
  // the occupancy sum: occ + n + (pool << alpha) <= size << alpha, or with
  // s = -alpha, ((occ + n) << s) + pool <= size.
  assign o_alpha_neg = i_qcfg.alpha[ALPHA_W-1];
  assign o_shift = o_alpha_neg ? SHIFT_W'(-$signed(i_qcfg.alpha)) : SHIFT_W'(i_qcfg.alpha);

  always_comb begin
    dyn_t n_own_dyn;
    dyn_t n1_dyn;
    dyn_t n2_dyn;
    dyn_t size_dyn;
    dyn_t base;
    dyn_t o2;
    dyn_t p2;
    n_own_dyn = dyn_t'(i_cells);
    n1_dyn = dyn_t'(i_cells_next);
    n2_dyn = dyn_t'(i_cells_next2);
    size_dyn = dyn_t'(i_pool_size);
    if (o_alpha_neg) begin
      base = size_dyn - (n_own_dyn <<< o_shift);
      o2 = n2_dyn <<< o_shift;
      p2 = n2_dyn;
      o_dyn_e1[1] = n1_dyn <<< o_shift;
      o_dyn_e1[2] = n1_dyn;
      o_dyn_e1[3] = (n1_dyn <<< o_shift) + n1_dyn;
    end else begin
      base = (size_dyn <<< o_shift) - n_own_dyn;
      o2 = n2_dyn;
      p2 = n2_dyn <<< o_shift;
      o_dyn_e1[1] = n1_dyn;
      o_dyn_e1[2] = n1_dyn <<< o_shift;
      o_dyn_e1[3] = n1_dyn + (n1_dyn <<< o_shift);
    end
    o_dyn_e1[0]   = '0;
    o_dyn_base[0] = base;
    o_dyn_base[1] = base - o2;
    o_dyn_base[2] = base - p2;
    o_dyn_base[3] = base - o2 - p2;
  end

  // fields read by the other stages
  logic unused_fields;
  assign unused_fields = ^{i_qcfg, i_icfg};

endmodule
