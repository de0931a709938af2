module sht_admit
  import sht_pkg::*;
  import sht_admit_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  glb_cfg_t                         i_glb_cfg,
    input  iclass_cfg_t                      i_iclass_cfg       [       NUM_ICLASS],
    input  wred_cfg_t                        i_wred_cfg         [NUM_WRED_PROFILES],
    input  cell_cnt_t                        i_refill_pool_size,
    output logic                             o_qcfg_rd_valid,
    output qid_t                             o_qcfg_rd_qid,
    input  qcfg_t                            i_qcfg,
    input  logic                             i_req_valid,
    input  adm_req_t                         i_req,
    input  qid_t        [ADM_QID_COPIES-1:0] i_req_qid_copy,
    output logic                             o_req_ready,
    output logic                             o_dec_valid,
    output adm_dec_t                         o_dec,
    input  logic                             i_rel_launch_valid,
    input  adm_rel_t                         i_rel_launch,
    input  logic                             i_cls_rel_valid,
    input  cls_rel_t                         i_cls_rel,
    input  logic                             i_rel_misc_valid,
    input  adm_rel_t                         i_rel_misc,
    output logic                             o_rel_misc_ready,
    input  logic                             i_rel_spill_valid,
    input  spill_rel_t                       i_rel_spill,
    output logic                             o_rel_spill_ready,
    input  logic                             i_rfe_valid,
    output logic                             o_rfe_ready,
    input  rf_evt_t                          i_rfe,
    output logic                             o_rsv_resp_valid,
    output logic                             o_rsv_ok,
    input  logic                             i_occ_rd_valid,
    input  qid_t                             i_occ_rd_qid,
    output logic                             o_occ_rd_ready,
    output logic                             o_occ_resp_valid,
    output cell_cnt_t                        o_occ_onchip,
    output cell_cnt_t                        o_occ_dram,
    output cell_cnt_t                        o_dram_cells_class [       NUM_ICLASS],
    output logic                             o_dram_lost,
    output logic                             o_dram_lost_set,
    output logic        [    NUM_ICLASS-1:0] o_xoff,
    output cell_cnt_t                        o_pool_used        [        NUM_POOLS],
    output cell_cnt_t                        o_refill_used,
    output logic        [              15:0] o_iclass_shared    [       NUM_ICLASS],
    output logic        [              15:0] o_iclass_hdrm      [       NUM_ICLASS],
    output logic        [    CELL_CNT_W-1:0] o_desc_used,
    input  logic                             i_cnt_rd_valid,
    input  qid_t                             i_cnt_rd_qid,
    output logic                             o_cnt_rd_ready,
    output logic                             o_cnt_rd_resp_valid,
    output cell_cnt_t                        o_cnt_rd_onchip,
    output cell_cnt_t                        o_cnt_rd_min,
    output cell_cnt_t                        o_cnt_rd_dram,
    output logic                             o_drop_valid,
    output qid_t                             o_drop_qid,
    output logic                             o_drop_lossless,
    output logic                             o_mark_valid,
    output qid_t                             o_mark_qid,
    output logic                             o_occ_evt_valid,
    output qid_t                             o_occ_evt_qid,
    output cell_cnt_t                        o_occ_evt_cells,
    output logic                             o_occ_rsv_valid,
    output qid_t                             o_occ_rsv_qid,
    output cell_cnt_t                        o_occ_rsv_cells,
    output logic                             o_init_done
);

  localparam int unsigned SHIFT_W = ALPHA_W + 1;
  localparam int unsigned ICLASS_SPAN = 2 ** ICLASS_W;

  // counters
  logic init_done;
  qcnt_t ram_charge;
  credit_t ram_credit;
  cell_cnt_t pool_used[NUM_POOLS];
  cell_cnt_t desc_used;
  cell_cnt_t shared_used[NUM_ICLASS];
  cell_cnt_t hdrm_used[NUM_ICLASS];

  // slot taken at the accept
  logic req_take;
  logic cnt_take;
  logic slot_read;
  (* dont_touch *) qid_t slot_qid;
  (* dont_touch *) qid_t slot_credit_qid;
  (* dont_touch *) qid_t slot_pipe_qid;
  logic [15:0] lfsr_value;
  slot_t s0_slot;
  nsum_t n_own;
  nsum_t n_next;
  nsum_t n_next2;
  logic s0_lossless;
  pool_t s0_pool;
  cell_cnt_t s0_pool_size;
  iclass_cfg_t s0_icfg;

  // stage 1
  slot_t s1_r;
  logic [15:0] s1_lfsr_r;
  nsum_set_t s1_sum_n_r;
  nsum_set_t s1_sum_x_r;
  nsum_t s1_n1_r;
  nsum_t s1_n2_r;
  logic s1_lossless_r;
  pool_t s1_pool_r;
  cell_cnt_t s1_pool_size_r;
  iclass_cfg_t s1_icfg_r;
  cell_cnt_t s1_desc_reserve_r;
  logic s1_glb_spill_en_r;
  logic s1_dyn_r;
  logic s1_ecn_mode_r;
  wred_cfg_t s1_wred_r[NUM_WRED_PROFILES];
  wred_cfg_t s1_wcfg;
  qcnt_t s1_charge;
  cell_cnt_t s1_occ_onchip;
  cell_cnt_t s1_occ_min;
  thr_set_t s1_thr_min;
  thr_set_t s1_thr_lim;
  thr_set_t s1_thr_pool;
  thr_set_t s1_thr_xoff;
  thr_set_t s1_thr_hdrm;
  thr_set_t s1_thr_desc;
  thr_set_t s1_thr_spill;
  logic s1_spill_en;
  cell_cnt_t s1_dram_view;
  logic s1_alpha_neg;
  logic [SHIFT_W-1:0] s1_shift;
  dyn_t s1_dyn_base[2*NUM_HYP];
  dyn_t s1_dyn_e1[2*NUM_HYP];
  logic s1_same_q1;
  logic s1_same_q2;
  logic s1_same_pool1;
  logic s1_same_pool2;
  logic s1_same_class1;
  logic s1_same_class2;

  // stage 2
  slot_t s2_r;
  pool_t s2_pool_r;
  logic s2_lossless_r;
  logic s2_dyn_r;
  logic s2_ecn_mode_r;
  nsum_set_t s2_sum_n_r;
  nsum_set_t s2_sum_x_r;
  qcnt_t s2_charge_r;
  cell_cnt_t s2_occ_onchip_r;
  cell_cnt_t s2_occ_min_r;
  thr_set_t s2_thr_min_r;
  thr_set_t s2_thr_lim_r;
  thr_set_t s2_thr_pool_r;
  thr_set_t s2_thr_xoff_r;
  thr_set_t s2_thr_hdrm_r;
  thr_set_t s2_thr_desc_r;
  thr_set_t s2_thr_spill_r;
  logic s2_spill_en_r;
  cell_cnt_t s2_dram_view_r;
  logic [NUM_HYP-1:0] s2_spill_over;
  logic s2_alpha_neg_r;
  logic [SHIFT_W-1:0] s2_shift_r;
  dyn_t s2_dyn_base_r[2*NUM_HYP];
  dyn_t s2_dyn_e1_r[2*NUM_HYP];
  logic s2_same_q1_r;
  logic s2_same_q2_r;
  logic s2_same_pool1_r;
  logic s2_same_pool2_r;
  logic s2_same_class1_r;
  logic s2_same_class2_r;
  logic s2_hit_o;
  logic s2_hit_m;
  logic s2_hit_p;
  logic s2_hit_s;
  logic s2_hit_h;
  logic s2_hit_d;
  cell_cnt_t s2_pool_cnt;
  cell_cnt_t s2_shared_cnt;
  cell_cnt_t s2_hdrm_cnt;
  logic [NUM_ICLASS-1:0] lossless_class;
  logic [ICLASS_SPAN-1:0] lossless_span;
  iclass_cfg_t iclass_cfg_span[ICLASS_SPAN];
  cell_cnt_t shared_span[ICLASS_SPAN];
  cell_cnt_t hdrm_span[ICLASS_SPAN];
  logic [NUM_HYP-1:0] s2_below_min;
  logic [NUM_HYP-1:0] s2_lim_ok;
  logic [NUM_HYP-1:0] s2_pool_ok;
  logic [NUM_HYP-1:0] s2_below_xoff;
  logic [NUM_HYP-1:0] s2_hdrm_ok;
  logic [NUM_HYP-1:0] s2_desc_ok;
  cell_cnt_t [NUM_HYP-1:0] s2_charge_o;
  cell_cnt_t [NUM_HYP-1:0] s2_charge_m_keep;
  cell_cnt_t [NUM_HYP-1:0] s2_charge_m_add;
  cell_cnt_t [NUM_HYP-1:0] s2_resp_o;
  cell_cnt_t [NUM_HYP-1:0] s2_resp_m;
  cell_cnt_t [NUM_HYP-1:0] s2_occ_after;
  dyn_t s2_dyn_occ;
  dyn_t s2_dyn_pool;
  dyn_t s2_dyn_y;
  dyn_t s2_dyn_thr[2*NUM_HYP];

  // stage 3
  slot_t s3_r;
  pool_t s3_pool_r;
  logic s3_lossless_r;
  logic s3_dyn_r;
  logic s3_ecn_mode_r;
  logic s3_same_q1_r;
  logic s3_same_pool1_r;
  logic s3_same_class1_r;
  logic [NUM_HYP-1:0] s3_below_min_r;
  logic [NUM_HYP-1:0] s3_lim_ok_r;
  logic [NUM_HYP-1:0] s3_pool_ok_r;
  logic [NUM_HYP-1:0] s3_below_xoff_r;
  logic [NUM_HYP-1:0] s3_hdrm_ok_r;
  logic [NUM_HYP-1:0] s3_desc_ok_r;
  logic [NUM_HYP-1:0] s3_spill_over_r;
  logic s3_spill_en_r;
  cell_cnt_t s3_dram_view_r;
  logic s3_spill;
  cell_cnt_t [NUM_HYP-1:0] s3_charge_o_r;
  cell_cnt_t [NUM_HYP-1:0] s3_charge_m_keep_r;
  cell_cnt_t [NUM_HYP-1:0] s3_charge_m_add_r;
  cell_cnt_t [NUM_HYP-1:0] s3_resp_o_r;
  cell_cnt_t [NUM_HYP-1:0] s3_resp_m_r;
  cell_cnt_t [NUM_HYP-1:0] s3_occ_after_r;
  dyn_t s3_dyn_y_r;
  dyn_t s3_dyn_thr_r[2*NUM_HYP];
  logic s3_hit_o;
  logic s3_hit_m;
  logic s3_hit_p;
  logic s3_hit_s;
  logic s3_hit_h;
  logic s3_hit_d;
  logic s3_below_min;
  logic s3_lim_ok;
  logic s3_pool_ok;
  logic s3_below_xoff;
  logic s3_hdrm_ok;
  logic s3_desc_ok;
  logic s3_dyn_ok;
  logic s3_thresh_ok;
  logic s3_wred_hit;
  logic s3_admit;
  decision_e s3_decision;
  drop_reason_e s3_reason;
  charge_e s3_charge;
  logic s3_class_charge;
  logic class_done_r;
  logic class_done_nxt;
  dec_info_t s3_info;

  // decision and the charge it writes
  dec_info_t dec_r;
  logic [NUM_ICLASS-1:0] dec_class_hit_r;
  logic [NUM_ICLASS-1:0] dec_class_hit_nxt;
  adm_dec_t dec_out_r;
  logic dec_valid_r;
  logic hist_valid_r;
  qid_t hist_qid_r;
  qcnt_t hist_charge_r;
  logic resp_valid_r;
  cell_cnt_t occ_after_r;
  cell_cnt_t resp_onchip_r;
  cell_cnt_t resp_min_r;
  cell_cnt_t resp_dram_r;

  // releases and refill events share one credit change per cycle
  logic rel_apply_valid_r;
  adm_rel_t rel_apply_r;
  logic spill_apply_valid_r;
  spill_rel_t spill_apply_r;
  logic [NUM_ICLASS-1:0] rel_class_hit_r;
  logic [NUM_ICLASS-1:0] cls_class_hit_r;
  pkt_cells_t cls_cells_r;
  logic [PKT_CELLS_W:0] pair_cells_r;
  logic rfe_valid_r;
  rf_evt_t rfe_r;
  logic rsv_grant;
  logic op_valid;
  credit_op_t op;
  logic op_apply;
  dram_cnt_t op_dram_old;
  logic refill_valid;
  logic refill_grow;
  cell_cnt_t refill_cells;
  burst_cells_t commit_pkts;

  // occupancy port
  logic occ_take;
  logic occ_valid_r;
  logic occ_resp_valid_r;
  cell_cnt_t occ_charge;
  cell_cnt_t occ_credit;
  dram_cnt_t occ_dram;
  cell_cnt_t occ_onchip_r;
  cell_cnt_t occ_dram_r;
  dram_cnt_t dram_total;

  // accept

  assign o_cnt_rd_ready = init_done && i_rst_n;
  assign cnt_take = i_cnt_rd_valid && o_cnt_rd_ready;
  assign o_req_ready = init_done && i_rst_n && !i_cnt_rd_valid;
  assign req_take = i_req_valid && o_req_ready;
  assign slot_read = req_take || cnt_take;
  // Each group of first-stage loads has its own select, kept apart in synthesis, so
  // that no queue net drives every RAM macro of the stage.
  assign slot_qid = cnt_take ? i_cnt_rd_qid : i_req_qid_copy[QCOPY_CHARGE];
  assign slot_credit_qid = cnt_take ? i_cnt_rd_qid : i_req_qid_copy[QCOPY_CREDIT];
  assign slot_pipe_qid = cnt_take ? i_cnt_rd_qid : i_req_qid_copy[QCOPY_PIPE];

  assign o_qcfg_rd_valid = req_take;
  assign o_qcfg_rd_qid = i_req_qid_copy[QCOPY_CFG];

  sht_lfsr #(
      .SEED(LFSR_SEED)
  ) u_lfsr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(req_take),
      .o_value  (lfsr_value)
  );

  always_comb begin
    s0_slot = '0;
    s0_slot.valid = req_take;
    s0_slot.cnt_rd = cnt_take;
    s0_slot.req = i_req;
    s0_slot.req.qid = slot_pipe_qid;
  end

  // class tables padded to the index range, reading zero past port 5
  assign lossless_class = i_glb_cfg.lossless;
  assign lossless_span  = ICLASS_SPAN'(lossless_class);

  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      iclass_cfg_span[k] = i_iclass_cfg[k];
      shared_span[k] = shared_used[k];
      hdrm_span[k] = hdrm_used[k];
    end
    for (int k = NUM_ICLASS; k < ICLASS_SPAN; k++) begin
      iclass_cfg_span[k] = '0;
      shared_span[k] = '0;
      hdrm_span[k] = '0;
    end
  end

  // The flop configuration is taken in the slot cycle, with the queue table read, so
  // that a commit completing in that cycle changes neither half of the decision.
  assign s0_lossless = lossless_span[i_req.iclass];
  assign s0_pool = i_glb_cfg.prio_pool[i_req.iclass[PRIO_W-1:0]*POOL_W+:POOL_W];
  assign s0_pool_size = i_glb_cfg.pool_size[s0_pool];
  assign s0_icfg = iclass_cfg_span[i_req.iclass];

  // cell sums of this request and the two ahead of it
  assign n_own   = NSUM_W'(i_req.cells);
  assign n_next  = NSUM_W'(s1_r.req.cells);
  assign n_next2 = NSUM_W'(s2_r.req.cells);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r.valid  <= 1'b0;
      s1_r.cnt_rd <= 1'b0;
    end else begin
      s1_r.valid  <= s0_slot.valid;
      s1_r.cnt_rd <= s0_slot.cnt_rd;
    end
    if (slot_read) begin
      s1_r.req  <= s0_slot.req;
      s1_lfsr_r <= lfsr_value;
      s1_n1_r   <= n_next;
      s1_n2_r   <= n_next2;
      s1_lossless_r <= s0_lossless;
      s1_pool_r <= s0_pool;
      s1_pool_size_r <= s0_pool_size;
      s1_icfg_r <= s0_icfg;
      s1_desc_reserve_r <= i_glb_cfg.desc_reserve;
      s1_glb_spill_en_r <= i_glb_cfg.spill_en;
      s1_dyn_r <= i_glb_cfg.dyn_thresh;
      s1_ecn_mode_r <= i_glb_cfg.ecn_mode;
      s1_wred_r <= i_wred_cfg;
      for (int h2 = 0; h2 < NUM_HYP; h2++) begin
        for (int h1 = 0; h1 < NUM_HYP; h1++) begin
          s1_sum_x_r[h2][h1] <= (h2 != 0 ? n_next2 : '0) + (h1 != 0 ? n_next : '0);
          s1_sum_n_r[h2][h1] <= n_own + (h2 != 0 ? n_next2 : '0) + (h1 != 0 ? n_next : '0);
        end
      end
    end
  end

  // stage 1, counters read and thresholds for each outcome ahead

  // the profile number comes with the queue configuration
  assign s1_wcfg = s1_wred_r[i_qcfg.wred_profile];

  // charges of the two newest decisions are not in the ram yet
  always_comb begin
    if (dec_r.valid && dec_r.admit && dec_r.qid == s1_r.req.qid) begin
      s1_charge = dec_r.charge_new;
    end else if (hist_valid_r && hist_qid_r == s1_r.req.qid) begin
      s1_charge = hist_charge_r;
    end else begin
      s1_charge = ram_charge;
    end
  end

  assign s1_occ_onchip = s1_charge.onchip - ram_credit.onchip;
  assign s1_occ_min = s1_charge.min - ram_credit.min;

  sht_admit_limits u_limits (
      .i_lossless    (s1_lossless_r),
      .i_desc_reserve(s1_desc_reserve_r),
      .i_qcfg        (i_qcfg),
      .i_icfg        (s1_icfg_r),
      .i_pool_size   (s1_pool_size_r),
      .i_cells       (s1_r.req.cells),
      .i_cells_next  (s1_n1_r),
      .i_cells_next2 (s1_n2_r),
      .i_sum_ahead   (s1_sum_x_r),
      .i_sum_with    (s1_sum_n_r),
      .o_thr_min     (s1_thr_min),
      .o_thr_lim     (s1_thr_lim),
      .o_thr_pool    (s1_thr_pool),
      .o_thr_xoff    (s1_thr_xoff),
      .o_thr_hdrm    (s1_thr_hdrm),
      .o_thr_desc    (s1_thr_desc),
      .o_thr_spill   (s1_thr_spill),
      .o_alpha_neg   (s1_alpha_neg),
      .o_shift       (s1_shift),
      .o_dyn_base    (s1_dyn_base),
      .o_dyn_e1      (s1_dyn_e1)
  );

  assign s1_spill_en = s1_glb_spill_en_r && i_qcfg.spill_en;
  assign s1_dram_view = (ram_credit.dram[DRAM_CNT_W-1:CELL_CNT_W] != '0) ? '1 :
      ram_credit.dram[CELL_CNT_W-1:0];

  // identities of the two decisions ahead
  assign s1_same_q1 = s2_r.valid && s2_r.req.qid == s1_r.req.qid;
  assign s1_same_q2 = s3_r.valid && s3_r.req.qid == s1_r.req.qid;
  assign s1_same_pool1 = s2_r.valid && s2_pool_r == s1_pool_r;
  assign s1_same_pool2 = s3_r.valid && s3_pool_r == s1_pool_r;
  assign s1_same_class1 = s2_r.valid && s2_r.req.iclass == s1_r.req.iclass;
  assign s1_same_class2 = s3_r.valid && s3_r.req.iclass == s1_r.req.iclass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r.valid  <= 1'b0;
      s2_r.cnt_rd <= 1'b0;
    end else begin
      s2_r.valid  <= s1_r.valid;
      s2_r.cnt_rd <= s1_r.cnt_rd;
    end
    if (s1_r.valid || s1_r.cnt_rd) begin
      s2_r.req <= s1_r.req;
      s2_pool_r <= s1_pool_r;
      s2_lossless_r <= s1_lossless_r;
      s2_dyn_r <= s1_dyn_r;
      s2_ecn_mode_r <= s1_ecn_mode_r;
      s2_sum_n_r <= s1_sum_n_r;
      s2_sum_x_r <= s1_sum_x_r;
      s2_charge_r <= s1_charge;
      s2_occ_onchip_r <= s1_occ_onchip;
      s2_occ_min_r <= s1_occ_min;
      s2_thr_min_r <= s1_thr_min;
      s2_thr_lim_r <= s1_thr_lim;
      s2_thr_pool_r <= s1_thr_pool;
      s2_thr_xoff_r <= s1_thr_xoff;
      s2_thr_hdrm_r <= s1_thr_hdrm;
      s2_thr_desc_r <= s1_thr_desc;
      s2_thr_spill_r <= s1_thr_spill;
      s2_spill_en_r <= s1_spill_en;
      s2_dram_view_r <= s1_dram_view;
      s2_alpha_neg_r <= s1_alpha_neg;
      s2_shift_r <= s1_shift;
      s2_dyn_base_r <= s1_dyn_base;
      s2_dyn_e1_r <= s1_dyn_e1;
      s2_same_q1_r <= s1_same_q1;
      s2_same_q2_r <= s1_same_q2;
      s2_same_pool1_r <= s1_same_pool1;
      s2_same_pool2_r <= s1_same_pool2;
      s2_same_class1_r <= s1_same_class1;
      s2_same_class2_r <= s1_same_class2;
    end
  end

  // stage 2, older decision ahead known

  assign s2_hit_d = dec_r.valid && dec_r.admit;
  assign s2_hit_o = s2_hit_d && s2_same_q2_r;
  assign s2_hit_m = s2_hit_o && dec_r.charge == CHG_MIN;
  assign s2_hit_p = s2_hit_d && dec_r.charge == CHG_POOL && s2_same_pool2_r;
  assign s2_hit_s = s2_hit_d && dec_r.class_charge && dec_r.charge != CHG_HDRM && s2_same_class2_r;
  assign s2_hit_h = s2_hit_d && dec_r.class_charge && dec_r.charge == CHG_HDRM && s2_same_class2_r;

  assign s2_pool_cnt = pool_used[s2_pool_r];
  assign s2_shared_cnt = shared_span[s2_r.req.iclass];
  assign s2_hdrm_cnt = hdrm_span[s2_r.req.iclass];

  function automatic logic at_most(cell_cnt_t value, thr_t limit);
    return $signed({{(THR_W - CELL_CNT_W) {1'b0}}, value}) <= limit;
  endfunction

  always_comb begin
    for (int h1 = 0; h1 < NUM_HYP; h1++) begin
      s2_below_min[h1] = at_most(s2_occ_min_r, s2_thr_min_r[s2_hit_m][h1]);
      s2_lim_ok[h1] = at_most(s2_occ_onchip_r, s2_thr_lim_r[s2_hit_o][h1]);
      s2_pool_ok[h1] = at_most(s2_pool_cnt, s2_thr_pool_r[s2_hit_p][h1]);
      s2_below_xoff[h1] = at_most(s2_shared_cnt, s2_thr_xoff_r[s2_hit_s][h1]);
      s2_hdrm_ok[h1] = at_most(s2_hdrm_cnt, s2_thr_hdrm_r[s2_hit_h][h1]);
      s2_desc_ok[h1] = at_most(desc_used, s2_thr_desc_r[s2_hit_d][h1]);
      s2_spill_over[h1] = !at_most(s2_occ_onchip_r, s2_thr_spill_r[s2_hit_o][h1]);
    end
  end

  // charge words written if this request is admitted, one per outcome ahead
  always_comb begin
    for (int h1 = 0; h1 < NUM_HYP; h1++) begin
      s2_charge_o[h1] = s2_charge_r.onchip + CELL_CNT_W'(s2_sum_n_r[s2_hit_o][h1]);
      s2_charge_m_keep[h1] = s2_charge_r.min + CELL_CNT_W'(s2_sum_x_r[s2_hit_m][h1]);
      s2_charge_m_add[h1] = s2_charge_r.min + CELL_CNT_W'(s2_sum_n_r[s2_hit_m][h1]);
      s2_resp_o[h1] = s2_occ_onchip_r + CELL_CNT_W'(s2_sum_x_r[s2_hit_o][h1]);
      s2_resp_m[h1] = s2_occ_min_r + CELL_CNT_W'(s2_sum_x_r[s2_hit_m][h1]);
      s2_occ_after[h1] = s2_occ_onchip_r + CELL_CNT_W'(s2_sum_n_r[s2_hit_o][h1]);
    end
  end

  // dynamic threshold, index {pool hit, queue hit} of the younger decision
  assign s2_dyn_occ = dyn_t'(s2_occ_onchip_r);
  assign s2_dyn_pool = dyn_t'(s2_pool_cnt);
  assign s2_dyn_y = s2_alpha_neg_r ? (s2_dyn_occ <<< s2_shift_r) + s2_dyn_pool :
      s2_dyn_occ + (s2_dyn_pool <<< s2_shift_r);
  always_comb begin
    for (int c = 0; c < 2 * NUM_HYP; c++) begin
      s2_dyn_thr[c] = s2_dyn_base_r[{s2_hit_p, s2_hit_o}] - s2_dyn_e1_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_r.valid  <= 1'b0;
      s3_r.cnt_rd <= 1'b0;
    end else begin
      s3_r.valid  <= s2_r.valid;
      s3_r.cnt_rd <= s2_r.cnt_rd;
    end
    if (s2_r.valid || s2_r.cnt_rd) begin
      s3_r.req <= s2_r.req;
      s3_pool_r <= s2_pool_r;
      s3_lossless_r <= s2_lossless_r;
      s3_dyn_r <= s2_dyn_r;
      s3_ecn_mode_r <= s2_ecn_mode_r;
      s3_same_q1_r <= s2_same_q1_r;
      s3_same_pool1_r <= s2_same_pool1_r;
      s3_same_class1_r <= s2_same_class1_r;
      s3_below_min_r <= s2_below_min;
      s3_lim_ok_r <= s2_lim_ok;
      s3_pool_ok_r <= s2_pool_ok;
      s3_below_xoff_r <= s2_below_xoff;
      s3_hdrm_ok_r <= s2_hdrm_ok;
      s3_desc_ok_r <= s2_desc_ok;
      s3_spill_over_r <= s2_spill_over;
      s3_spill_en_r <= s2_spill_en_r;
      s3_dram_view_r <= s2_dram_view_r;
      s3_charge_o_r <= s2_charge_o;
      s3_charge_m_keep_r <= s2_charge_m_keep;
      s3_charge_m_add_r <= s2_charge_m_add;
      s3_resp_o_r <= s2_resp_o;
      s3_resp_m_r <= s2_resp_m;
      s3_occ_after_r <= s2_occ_after;
      s3_dyn_y_r <= s2_dyn_y;
      s3_dyn_thr_r <= s2_dyn_thr;
    end
  end

  // stage 3, younger decision ahead known

  assign s3_hit_d = dec_r.valid && dec_r.admit;
  assign s3_hit_o = s3_hit_d && s3_same_q1_r;
  assign s3_hit_m = s3_hit_o && dec_r.charge == CHG_MIN;
  assign s3_hit_p = s3_hit_d && dec_r.charge == CHG_POOL && s3_same_pool1_r;
  assign s3_hit_s = s3_hit_d && dec_r.class_charge && dec_r.charge != CHG_HDRM && s3_same_class1_r;
  assign s3_hit_h = s3_hit_d && dec_r.class_charge && dec_r.charge == CHG_HDRM && s3_same_class1_r;

  assign s3_below_min = s3_below_min_r[s3_hit_m];
  assign s3_lim_ok = s3_lim_ok_r[s3_hit_o];
  assign s3_pool_ok = s3_pool_ok_r[s3_hit_p];
  assign s3_below_xoff = s3_below_xoff_r[s3_hit_s];
  assign s3_hdrm_ok = s3_hdrm_ok_r[s3_hit_h];
  assign s3_desc_ok = s3_desc_ok_r[s3_hit_d];
  assign s3_dyn_ok = s3_dyn_y_r <= s3_dyn_thr_r[{s3_hit_p, s3_hit_o}];
  assign s3_thresh_ok = s3_dyn_r ? s3_dyn_ok : s3_lim_ok;

  sht_admit_wred u_wred (
      .i_clk        (i_clk),
      .i_s1_load    (s1_r.valid),
      .i_s2_load    (s2_r.valid),
      .i_cfg        (s1_wcfg),
      .i_enable     (i_qcfg.wred_en),
      .i_charge     (s1_charge.onchip),
      .i_credit     (ram_credit.onchip),
      .i_occupancy  (s1_occ_onchip),
      .i_cells_next (s1_n1_r),
      .i_cells_next2(s1_n2_r),
      .i_sum_ahead  (s1_sum_x_r),
      .i_lfsr       (s1_lfsr_r),
      .i_hit_older  (s2_hit_o),
      .i_hit_younger(s3_hit_o),
      .o_hit        (s3_wred_hit)
  );

  sht_admit_rules u_rules (
      .i_lossless   (s3_lossless_r),
      .i_desc_ok    (s3_desc_ok),
      .i_below_min  (s3_below_min),
      .i_pool_ok    (s3_pool_ok),
      .i_below_xoff (s3_below_xoff),
      .i_hdrm_ok    (s3_hdrm_ok),
      .i_thresh_ok  (s3_thresh_ok),
      .i_wred_hit   (s3_wred_hit),
      .i_ecn_mode   (s3_ecn_mode_r),
      .i_ecn_capable(s3_r.req.ecn_capable),
      .o_admit      (s3_admit),
      .o_decision   (s3_decision),
      .o_reason     (s3_reason),
      .o_charge     (s3_charge)
  );

  // spill flag on the occupancy after this copy's own charge
  assign s3_spill = s3_admit && !s3_lossless_r && s3_spill_en_r && s3_spill_over_r[s3_hit_o];

  // class counters are charged by the first admitted copy of a packet
  assign s3_class_charge = s3_admit && (s3_r.req.first_copy || !class_done_r);
  assign class_done_nxt = s3_r.req.first_copy ? s3_admit : (class_done_r || s3_admit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_done_r <= 1'b0;
    end else if (s3_r.valid) begin
      class_done_r <= class_done_nxt;
    end
  end

  always_comb begin
    s3_info = '0;
    s3_info.valid = s3_r.valid;
    s3_info.admit = s3_admit;
    s3_info.charge = s3_charge;
    s3_info.class_charge = s3_class_charge;
    s3_info.qid = s3_r.req.qid;
    s3_info.pool = s3_pool_r;
    s3_info.cells = s3_r.req.cells;
    s3_info.charge_new.onchip = s3_charge_o_r[s3_hit_o];
    s3_info.charge_new.min = (s3_charge == CHG_MIN) ? s3_charge_m_add_r[s3_hit_m] :
        s3_charge_m_keep_r[s3_hit_m];
  end

  // decision out, counter charge
  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      dec_class_hit_nxt[k] = s3_r.valid && s3_class_charge && s3_r.req.iclass == iclass_t'(k);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r.valid <= 1'b0;
      dec_r.admit <= 1'b0;
      hist_valid_r <= 1'b0;
      dec_valid_r <= 1'b0;
      resp_valid_r <= 1'b0;
      dec_class_hit_r <= '0;
    end else begin
      dec_class_hit_r <= dec_class_hit_nxt;
      dec_r.valid <= s3_info.valid;
      dec_r.admit <= s3_info.admit;
      hist_valid_r <= dec_r.valid && dec_r.admit;
      dec_valid_r <= s3_r.valid;
      resp_valid_r <= s3_r.cnt_rd;
    end
    if (s3_r.valid) begin
      dec_r.charge <= s3_info.charge;
      dec_r.class_charge <= s3_info.class_charge;
      dec_r.qid <= s3_info.qid;
      dec_r.pool <= s3_info.pool;
      dec_r.cells <= s3_info.cells;
      dec_r.charge_new <= s3_info.charge_new;
      dec_out_r.decision <= s3_decision;
      dec_out_r.reason <= s3_reason;
      dec_out_r.charge <= s3_charge;
      dec_out_r.pool <= s3_pool_r;
      dec_out_r.lossless <= s3_lossless_r;
      dec_out_r.spill <= s3_spill;
      occ_after_r <= s3_occ_after_r[s3_hit_o];
    end
    if (dec_r.valid && dec_r.admit) begin
      hist_qid_r <= dec_r.qid;
      hist_charge_r <= dec_r.charge_new;
    end
    if (s3_r.cnt_rd) begin
      resp_onchip_r <= s3_resp_o_r[s3_hit_o];
      resp_min_r <= s3_resp_m_r[s3_hit_m];
      resp_dram_r <= s3_dram_view_r;
    end
  end

  assign o_dec_valid = dec_valid_r;
  assign o_dec = dec_out_r;
  assign o_drop_valid = dec_valid_r && dec_out_r.decision == DEC_DROP;
  assign o_drop_qid = dec_r.qid;
  assign o_drop_lossless = dec_out_r.lossless;
  assign o_mark_valid = dec_valid_r && dec_out_r.decision == DEC_MARK;
  assign o_mark_qid = dec_r.qid;

  // occupancy of the queue after the charge of an admitted copy
  assign o_occ_evt_valid = dec_r.valid && dec_r.admit;
  assign o_occ_evt_qid = dec_r.qid;
  assign o_occ_evt_cells = occ_after_r;

  assign o_cnt_rd_resp_valid = resp_valid_r;
  assign o_cnt_rd_onchip = resp_onchip_r;
  assign o_cnt_rd_min = resp_min_r;
  assign o_cnt_rd_dram = resp_dram_r;

  sht_admit_credit u_credit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done),
      .i_refill_pool_size(i_refill_pool_size),
      .i_refill_used     (o_refill_used),
      .i_rel_launch_valid(i_rel_launch_valid),
      .i_rel_launch      (i_rel_launch),
      .i_cls_rel_valid   (i_cls_rel_valid),
      .i_cls_rel         (i_cls_rel),
      .i_rel_misc_valid  (i_rel_misc_valid),
      .i_rel_misc        (i_rel_misc),
      .o_rel_misc_ready  (o_rel_misc_ready),
      .i_rel_spill_valid (i_rel_spill_valid),
      .i_rel_spill       (i_rel_spill),
      .o_rel_spill_ready (o_rel_spill_ready),
      .i_rfe_valid       (i_rfe_valid),
      .o_rfe_ready       (o_rfe_ready),
      .i_rfe             (i_rfe),
      .o_rsv_resp_valid  (o_rsv_resp_valid),
      .o_rsv_grant       (rsv_grant),
      .o_op_valid        (op_valid),
      .o_op              (op),
      .o_rel_valid       (rel_apply_valid_r),
      .o_rel             (rel_apply_r),
      .o_spill_valid     (spill_apply_valid_r),
      .o_spill           (spill_apply_r),
      .o_rel_class_hit   (rel_class_hit_r),
      .o_cls_class_hit   (cls_class_hit_r),
      .o_cls_cells       (cls_cells_r),
      .o_pair_cells      (pair_cells_r),
      .o_rfe_valid       (rfe_valid_r),
      .o_rfe             (rfe_r),
      .o_refill_valid    (refill_valid),
      .o_refill_grow     (refill_grow),
      .o_refill_cells    (refill_cells),
      .o_commit_pkts     (commit_pkts)
  );

  assign o_rsv_ok = rsv_grant;

  sht_admit_qcnt u_qcnt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (init_done),
      .i_rd_valid     (slot_read),
      .i_rd_qid       (slot_qid),
      .i_rd_credit_qid(slot_credit_qid),
      .o_rd_charge    (ram_charge),
      .o_rd_credit    (ram_credit),
      .i_occ_valid    (occ_take),
      .i_occ_qid      (i_occ_rd_qid),
      .o_occ_charge   (occ_charge),
      .o_occ_credit   (occ_credit),
      .o_occ_dram     (occ_dram),
      .i_chg_valid    (dec_r.valid && dec_r.admit),
      .i_chg_qid      (dec_r.qid),
      .i_chg_value    (dec_r.charge_new),
      .i_op_valid     (op_valid),
      .i_op           (op),
      .i_op_grant     (rsv_grant),
      .o_op_apply     (op_apply),
      .o_op_dram_old  (op_dram_old),
      .o_rsv_occ_valid(o_occ_rsv_valid),
      .o_rsv_occ_qid  (o_occ_rsv_qid),
      .o_rsv_occ_cells(o_occ_rsv_cells)
  );

  sht_admit_dram u_dram (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pop_valid       (rel_apply_valid_r && rel_apply_r.spill),
      .i_pop_iclass      (rel_apply_r.iclass),
      .i_pop_cells       (CELL_CNT_W'(rel_apply_r.cells)),
      .i_class_valid     (rfe_valid_r && rfe_r.kind == RFE_CLASS),
      .i_class_iclass    (rfe_r.iclass),
      .i_class_cells     (CELL_CNT_W'(rfe_r.landed)),
      .i_commit_valid    (rfe_valid_r && rfe_r.kind == RFE_COMMIT),
      .i_commit_cells    (CELL_CNT_W'(rfe_r.landed)),
      .i_abandon_valid   (rfe_valid_r && rfe_r.kind == RFE_ABANDON),
      .i_abandon_cells   (op_dram_old),
      .o_dram_cells_class(o_dram_cells_class),
      .o_dram_total      (dram_total),
      .o_dram_lost       (o_dram_lost),
      .o_dram_lost_set   (o_dram_lost_set)
  );

  // occupancy for the spill engine, no bypass of the newest changes
  assign o_occ_rd_ready = init_done && i_rst_n;
  assign occ_take = i_occ_rd_valid && o_occ_rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_valid_r <= 1'b0;
      occ_resp_valid_r <= 1'b0;
    end else begin
      occ_valid_r <= occ_take;
      occ_resp_valid_r <= occ_valid_r;
    end
    if (occ_valid_r) begin
      occ_onchip_r <= occ_charge - occ_credit;
      occ_dram_r   <= (occ_dram[DRAM_CNT_W-1:CELL_CNT_W] != '0) ? '1 : occ_dram[CELL_CNT_W-1:0];
    end
  end

  assign o_occ_resp_valid = occ_resp_valid_r;
  assign o_occ_onchip = occ_onchip_r;
  assign o_occ_dram = occ_dram_r;

  sht_admit_flops u_flops (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lossless     (lossless_class),
      .i_iclass_cfg   (i_iclass_cfg),
      .i_chg_valid    (dec_r.valid && dec_r.admit),
      .i_chg_charge   (dec_r.charge),
      .i_chg_class_hit(dec_class_hit_r),
      .i_chg_pool     (dec_r.pool),
      .i_chg_cells    (dec_r.cells),
      .i_rel_valid    (rel_apply_valid_r),
      .i_rel          (rel_apply_r),
      .i_spill_valid  (spill_apply_valid_r),
      .i_spill        (spill_apply_r),
      .i_rel_class_hit(rel_class_hit_r),
      .i_cls_class_hit(cls_class_hit_r),
      .i_cls_cells    (cls_cells_r),
      .i_pair_cells   (pair_cells_r),
      .i_refill_valid (refill_valid),
      .i_refill_grow  (refill_grow),
      .i_refill_cells (refill_cells),
      .i_commit_pkts  (commit_pkts),
      .o_pool_used    (pool_used),
      .o_refill_used  (o_refill_used),
      .o_desc_used    (desc_used),
      .o_shared_used  (shared_used),
      .o_hdrm_used    (hdrm_used),
      .o_xoff         (o_xoff)
  );

  assign o_pool_used = pool_used;
  assign o_desc_used = desc_used;
  assign o_init_done = init_done;

  always_comb begin
    for (int k = 0; k < NUM_ICLASS; k++) begin
      o_iclass_shared[k] = shared_used[k][15:0];
      o_iclass_hdrm[k]   = hdrm_used[k][15:0];
    end
  end

  // fields kept for other units
  logic unused_inputs;
  assign unused_inputs = ^{i_req.qid, i_req.bytes, i_req.last_copy, i_qcfg.strict, i_qcfg.quantum,
      i_qcfg.spill_exit, i_qcfg.refill_target, i_qcfg.dram_weight, s1_icfg_r.xon,
      i_glb_cfg.dram_base, i_glb_cfg.dram_blocks, i_rel_launch.lossless, i_rel_misc.lossless,
      op_apply, dram_total, rfe_r};

`ifndef SYNTHESIS
  logic [ADM_LAT-1:0] accept_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_hist_r <= '0;
    end else begin
      accept_hist_r <= {accept_hist_r[ADM_LAT-2:0], req_take};
    end
  end

  a_one_decision_per_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid == accept_hist_r[ADM_LAT-1])
  else $error("sht_admit: decision not exactly ADM_LAT after its request");
  a_no_accept_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !o_req_ready && !o_rel_misc_ready);
  a_no_launch_release_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !i_rel_launch_valid);
  a_no_class_release_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !i_cls_rel_valid);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_req_qid_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> i_req_qid_copy == {ADM_QID_COPIES{i_req.qid}});
  a_misc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rel_misc_valid && !o_rel_misc_ready |=> i_rel_misc_valid && $stable(
      i_rel_misc
  ));
  a_cnt_rd_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && cnt_take |-> ##ADM_LAT o_cnt_rd_resp_valid);
  a_occupancy_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_r.valid |-> s1_occ_onchip <= CELL_CNT_W'(NUM_CELLS) && s1_occ_min <= s1_occ_onchip)
  else $error("sht_admit: queue %0d occupancy out of range", s1_r.req.qid);

  a_rfe_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rfe_valid && o_rfe_ready && i_rfe.kind != RFE_CLASS |=> op_apply);
  a_occ_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && occ_take |-> ##2 o_occ_resp_valid);
  a_occ_only_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_occ_resp_valid |-> $past(
      occ_take, 2
  ));
  // credit seen by each decision, carried to its charge to check the occupancy it reports
  cell_cnt_t credit_seen_r[3];

  always_ff @(posedge i_clk) begin
    if (s1_r.valid) begin
      credit_seen_r[0] <= ram_credit.onchip;
    end
    if (s2_r.valid) begin
      credit_seen_r[1] <= credit_seen_r[0];
    end
    if (s3_r.valid) begin
      credit_seen_r[2] <= credit_seen_r[1];
    end
  end

  a_occ_evt_matches_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_occ_evt_valid |-> o_occ_evt_cells == dec_r.charge_new.onchip - credit_seen_r[2]);
  a_occ_evt_covers_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_occ_evt_valid |-> o_occ_evt_cells >= CELL_CNT_W'(dec_r.cells));
  // inputs of the previous cycle, to check that a decision takes its flop fields from
  // the cycle of its table read
  glb_cfg_t glb_seen_r;
  iclass_cfg_t iclass_seen_r[NUM_ICLASS];
  wred_cfg_t wred_seen_r[NUM_WRED_PROFILES];
  logic qcfg_read_r;
  logic [ICLASS_SPAN-1:0] lossless_seen;
  pool_t pool_seen;

  always_ff @(posedge i_clk) begin
    glb_seen_r <= i_glb_cfg;
    iclass_seen_r <= i_iclass_cfg;
    wred_seen_r <= i_wred_cfg;
    qcfg_read_r <= o_qcfg_rd_valid;
  end

  logic unused_seen;
  assign unused_seen = ^{glb_seen_r.dram_base, glb_seen_r.dram_blocks};
  assign lossless_seen = ICLASS_SPAN'(glb_seen_r.lossless);
  assign pool_seen = glb_seen_r.prio_pool[s1_r.req.iclass[PRIO_W-1:0]*POOL_W+:POOL_W];

  a_config_of_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_r.valid |-> qcfg_read_r && s1_lossless_r == lossless_seen[s1_r.req.iclass] &&
      s1_pool_r == pool_seen && s1_pool_size_r == glb_seen_r.pool_size[pool_seen] &&
      s1_desc_reserve_r == glb_seen_r.desc_reserve && s1_glb_spill_en_r == glb_seen_r.spill_en &&
      s1_dyn_r == glb_seen_r.dyn_thresh && s1_ecn_mode_r == glb_seen_r.ecn_mode &&
      s1_wcfg == wred_seen_r[i_qcfg.wred_profile])
  else $error("sht_admit: queue %0d decided with flop fields of another cycle", s1_r.req.qid);
  a_class_config_of_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_r.valid && s1_r.req.iclass < iclass_t'(NUM_ICLASS) |->
      s1_icfg_r == iclass_seen_r[s1_r.req.iclass])
  else $error("sht_admit: queue %0d decided with class fields of another cycle", s1_r.req.qid);
  a_spill_only_admitted_lossy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && o_dec.spill |-> o_dec.decision != DEC_DROP && !o_dec.lossless);
`endif

endmodule
