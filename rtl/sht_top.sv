module sht_top
  import sht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ingress stream
    input  logic                   i_in_tvalid,
    output logic                   o_in_tready,
    input  logic [BEAT_DATA_W-1:0] i_in_tdata,
    input  logic [BEAT_KEEP_W-1:0] i_in_tkeep,
    input  logic                   i_in_tlast,
    input  logic [  IN_USER_W-1:0] i_in_tuser,

    // egress stream
    output logic                   o_eg_tvalid,
    input  logic                   i_eg_tready,
    output logic [BEAT_DATA_W-1:0] o_eg_tdata,
    output logic [BEAT_KEEP_W-1:0] o_eg_tkeep,
    output logic                   o_eg_tlast,
    output logic [     PORT_W-1:0] o_eg_tdest,
    output logic [  EG_USER_W-1:0] o_eg_tuser,

    // credits and pfc
    input  logic [          NUM_PORTS-1:0] i_credit_return,
    output logic [NUM_PORTS*NUM_PRIOS-1:0] o_pfc_xoff,
    input  logic [NUM_PORTS*NUM_PRIOS-1:0] i_pfc_pause,

    // dram master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // control
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq
);

  // configuration
  glb_cfg_t glb_cfg;
  iclass_cfg_t iclass_cfg[NUM_ICLASS];
  eclass_cfg_t eclass_cfg[NUM_ECLASS];
  port_cfg_t port_cfg[NUM_PORTS];
  wred_cfg_t wred_cfg[NUM_WRED_PROFILES];
  cell_cnt_t refill_pool_size;
  logic commit;
  logic init_done;

  // admission
  logic adm_req_valid;
  adm_req_t adm_req;
  qid_t [sht_admit_pkg::ADM_QID_COPIES-1:0] adm_req_qid_copy;
  logic adm_req_ready;
  logic adm_dec_valid;
  adm_dec_t adm_dec;
  logic [NUM_QCFG_RD-1:0] qcfg_rd_valid;
  qid_t qcfg_rd_qid[NUM_QCFG_RD];
  qcfg_t qcfg[NUM_QCFG_RD];
  logic mcast_rel_valid;
  adm_rel_t mcast_rel;
  logic mcast_rel_ready;
  logic qm_rel_valid;
  adm_rel_t qm_rel;
  logic qm_rel_mcast;
  cell_id_t qm_rel_head;
  logic launch_rel_valid;
  adm_rel_t launch_rel;
  logic cls_rel_valid;
  cls_rel_t cls_rel;
  logic spill_rel_valid;
  logic spill_rel_ready;
  spill_rel_t spill_rel;
  logic [NUM_ICLASS-1:0] xoff;
  cell_cnt_t pool_used[NUM_POOLS];
  cell_cnt_t refill_used;
  logic [15:0] iclass_shared[NUM_ICLASS];
  logic [15:0] iclass_hdrm[NUM_ICLASS];
  logic [CELL_CNT_W-1:0] desc_used;
  logic cnt_rd_valid;
  qid_t cnt_rd_qid;
  logic cnt_rd_ready;
  logic cnt_rd_resp_valid;
  cell_cnt_t cnt_rd_onchip;
  cell_cnt_t cnt_rd_min;
  cell_cnt_t cnt_rd_dram;
  cell_cnt_t dram_cells_class[NUM_ICLASS];
  logic dram_lost;
  logic dram_lost_set;
  logic drop_valid;
  qid_t drop_qid;
  logic drop_lossless;
  logic mark_valid;
  qid_t mark_qid;
  logic occ_evt_valid;
  qid_t occ_evt_qid;
  cell_cnt_t occ_evt_cells;
  logic occ_rsv_valid;
  qid_t occ_rsv_qid;
  cell_cnt_t occ_rsv_cells;
  logic admit_init_done;

  // statistics
  logic stats_rd_valid;
  logic stats_rd_ready;
  qid_t stats_rd_qid;
  logic [2:0] stats_rd_word;
  cell_cnt_t stats_rd_restart;
  logic stats_rd_resp_valid;
  logic [APB_DATA_W-1:0] stats_rd_data;
  logic watermark;
  logic counter_wrap;
  logic stats_init_done;

  // ingress and replication
  logic len_err;
  logic qid_err;
  logic pkt_req_valid;
  pkt_req_t pkt_req;
  logic pkt_req_ready;
  logic pkt_dec_valid;
  pkt_dec_t pkt_dec;
  logic pkt_end_valid;
  pkt_end_t pkt_end;
  logic pkt_end_ready;
  logic mcast_rd_valid;
  logic [GROUP_W-1:0] mcast_rd_group;
  logic [MAX_COPIES-1:0] mcast_copy_valid;
  qid_t mcast_copy_qid[MAX_COPIES];
  logic mcast_discard;
  logic mcast_cnt_set_valid;
  cell_id_t mcast_cnt_set_cell;
  refcnt_t mcast_cnt_set_copies;
  logic mcast_cnt_set_ready;

  // cell buffer
  logic cbw_valid;
  logic cbw_ready;
  logic [BEAT_DATA_W-1:0] cbw_data;
  logic cbw_two;
  logic cbw_sop;
  logic cbw_eop;
  refcnt_t cbw_refcnt;
  logic [LAST_BYTES_W-1:0] cbw_last_bytes;
  logic cbw_pair_valid;
  pair_t cbw_pair;
  logic dqr_valid;
  logic dqr_ready;
  pair_t dqr_pair;
  logic [3:0] dqr_tag;
  logic dqd_valid;
  logic [BEAT_DATA_W-1:0] dqd_data;
  logic dql_valid;
  pair_t dql_next;
  logic [3:0] dqd_tag;
  cell_cnt_t free_cells;
  logic cellbuf_init_done;

  // queue manager
  logic enq_valid;
  logic enq_ready;
  qm_enq_t enq;
  logic evt_enq_valid;
  qm_evt_t evt_enq;
  logic evt_deq_valid;
  qm_evt_t evt_deq;
  logic hcnt_valid;
  qid_t hcnt_qid;
  cell_cnt_t hcnt_cells;
  logic qm_launch_valid;
  launch_t qm_launch;
  logic qstat_rd_valid;
  qid_t qstat_rd_qid;
  logic qstat_resp_valid;
  logic [CELL_CNT_W-1:0] qstat_pkts;
  mig_state_e qstat_state;
  logic qm_init_done;

  // scheduler and dequeue
  logic sched_launch_valid;
  qid_t sched_launch_qid;
  port_t sched_launch_port;
  logic [sht_qm_pkg::LAUNCH_COPIES-1:0] sched_launch_copy_valid;
  qid_t [sht_qm_pkg::LAUNCH_COPIES-1:0] sched_launch_copy_qid;
  logic deq_room;
  logic qcfg_shadow_valid;
  qid_t qcfg_shadow_qid;
  qcfg_t qcfg_shadow;
  logic deq_beat_sent;
  logic pkt_valid;
  qid_t pkt_qid;
  pkt_bytes_t pkt_bytes;

  // migration
  logic dram_room;
  logic mig_evt_valid;
  mig_evt_t mig_evt;
  logic mig_cmd_valid;
  logic mig_cmd_ready;
  mig_cmd_t mig_cmd;
  logic sp_req_valid;
  logic sp_req_ready;
  sp_req_t sp_req;
  logic sp_stop;
  logic sp_ack_valid;
  sp_ack_t sp_ack;
  logic sp_resp_valid;
  sp_resp_t sp_resp;
  logic rfa_valid;
  logic rfa_ready;
  qm_enq_t rfa;
  logic occ_rd_valid;
  qid_t occ_rd_qid;
  logic occ_rd_ready;
  logic occ_resp_valid;
  cell_cnt_t occ_onchip;
  cell_cnt_t occ_dram;
  logic rfe_valid;
  logic rfe_ready;
  rf_evt_t rfe;
  logic rsv_resp_valid;
  logic rsv_ok;

  // cell buffer migration ports
  logic spr_valid;
  logic spr_ready;
  cell_id_t spr_cell;
  logic spd_valid;
  logic [CELL_DATA_W-1:0] spd_data;
  sht_cellbuf_pkg::cell_link_t spd_meta;
  logic rfw_valid;
  logic rfw_ready;
  logic [CELL_DATA_W-1:0] rfw_data;
  cell_id_t rfw_mate;
  logic rfw_mate_valid;
  cell_id_t rfw_cell;
  logic lnk_valid;
  logic lnk_ready;
  pair_t lnk_pair;
  pair_t lnk_next;
  logic rff_valid;
  logic rff_ready;
  cell_id_t rff_cell;
  logic rff_next_valid;
  pair_t rff_next;

  // spill and refill
  logic seg_start_valid;
  seg_start_t seg_start;
  logic blk_written_valid;
  qid_t blk_written_qid;
  logic blk_done_valid;
  qid_t blk_done_qid;
  logic abandon_req_valid;
  qid_t abandon_req_qid;
  logic abandon_valid;
  qid_t abandon_qid;
  logic [NUM_QUEUES-1:0] abandon_pend;
  logic wr_err_valid;
  qid_t wr_err_qid;

  // block manager
  logic alloc_req;
  logic alloc_done;
  logic alloc_ok;
  dram_blk_t alloc_blk;
  logic free_sp_valid;
  logic free_sp_ready;
  dram_blk_t free_sp_blk;
  logic free_rf_valid;
  logic free_rf_ready;
  dram_blk_t free_rf_blk;

  // arbiter
  logic [NUM_QUEUES-1:0] rf_work;
  logic [NUM_QUEUES-1:0] sp_work;
  logic [NUM_QUEUES-1:0] rf_pend;
  logic [NUM_QUEUES-1:0] sp_pend;
  logic rf_grant_valid;
  qid_t rf_grant_qid;
  logic rf_result_valid;
  logic rf_result_used;
  logic sp_grant_valid;
  qid_t sp_grant_qid;
  logic sp_result_valid;
  logic sp_result_used;

  // dram sub-channels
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

  // dram status
  logic sp_bresp_err;
  logic [7:0] sp_lost_blocks;
  logic sp_dram_lost;
  logic seg_drop_valid;
  qid_t seg_drop_qid;
  cell_cnt_t seg_drop_pkts;
  cell_cnt_t abandon_pkts;
  logic rf_rresp_err;
  logic [7:0] rf_lost_blocks;
  logic bk_pool_empty;
  logic bk_bresp_err;
  logic bk_rresp_err;
  logic [7:0] bk_lost_blocks;
  logic [DRAM_BLK_W:0] bk_free_blocks;

  // dram error sources summed for the registers
  logic [1:0] bresp_err;
  logic [1:0] rresp_err;
  logic dram_pool_empty;
  logic [8:0] dram_lost_blocks;

  assign bresp_err = {1'b0, sp_bresp_err} + {1'b0, bk_bresp_err};
  assign rresp_err = {1'b0, rf_rresp_err} + {1'b0, bk_rresp_err};
  assign dram_pool_empty = bk_pool_empty;
  assign dram_lost_blocks = 9'(sp_lost_blocks) + 9'(rf_lost_blocks) + 9'(bk_lost_blocks);

  sht_regs #(
      .NUM_INIT_UNITS(4)
  ) u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_apb_psel           (i_apb_psel),
      .i_apb_penable        (i_apb_penable),
      .i_apb_pwrite         (i_apb_pwrite),
      .i_apb_paddr          (i_apb_paddr),
      .i_apb_pwdata         (i_apb_pwdata),
      .i_apb_pstrb          (i_apb_pstrb),
      .i_apb_pprot          (i_apb_pprot),
      .o_apb_prdata         (o_apb_prdata),
      .o_apb_pready         (o_apb_pready),
      .o_apb_pslverr        (o_apb_pslverr),
      .o_irq                (o_irq),
      .o_glb_cfg            (glb_cfg),
      .o_iclass_cfg         (iclass_cfg),
      .o_eclass_cfg         (eclass_cfg),
      .o_port_cfg           (port_cfg),
      .o_wred_cfg           (wred_cfg),
      .o_refill_pool_size   (refill_pool_size),
      .o_commit             (commit),
      .i_qcfg_rd_valid      (qcfg_rd_valid),
      .i_qcfg_rd_qid        (qcfg_rd_qid),
      .o_qcfg               (qcfg),
      .o_qcfg_shadow_valid  (qcfg_shadow_valid),
      .o_qcfg_shadow_qid    (qcfg_shadow_qid),
      .o_qcfg_shadow        (qcfg_shadow),
      .i_mcast_rd_valid     (mcast_rd_valid),
      .i_mcast_rd_group     (mcast_rd_group),
      .o_mcast_copy_valid   (mcast_copy_valid),
      .o_mcast_copy_qid     (mcast_copy_qid),
      .i_init_done_units    ({stats_init_done, admit_init_done, qm_init_done, cellbuf_init_done}),
      .o_init_done          (init_done),
      .i_pool_used          (pool_used),
      .i_refill_used        (refill_used),
      .i_iclass_shared      (iclass_shared),
      .i_iclass_hdrm        (iclass_hdrm),
      .i_desc_used          (desc_used),
      .i_free_cells         (free_cells),
      .i_cbw_valid          (cbw_valid),
      .i_cbw_ready          (cbw_ready),
      .i_dram_free_blocks   (bk_free_blocks),
      .i_len_err            (len_err),
      .i_qid_err            (qid_err),
      .i_mcast_discard      (mcast_discard),
      .i_lossless_drop      (drop_valid && drop_lossless),
      .i_bresp_err          (bresp_err),
      .i_rresp_err          (rresp_err),
      .i_dram_pool_empty    (dram_pool_empty),
      .i_dram_lost          (dram_lost),
      .i_dram_lost_set      (dram_lost_set || sp_dram_lost),
      .i_dram_lost_blocks   (dram_lost_blocks),
      .i_watermark          (watermark),
      .i_counter_wrap       (counter_wrap),
      .o_cnt_rd_valid       (cnt_rd_valid),
      .o_cnt_rd_qid         (cnt_rd_qid),
      .i_cnt_rd_ready       (cnt_rd_ready),
      .i_cnt_rd_resp_valid  (cnt_rd_resp_valid),
      .i_cnt_rd_onchip      (cnt_rd_onchip),
      .i_cnt_rd_min         (cnt_rd_min),
      .i_cnt_rd_dram        (cnt_rd_dram),
      .o_qstat_rd_valid     (qstat_rd_valid),
      .o_qstat_rd_qid       (qstat_rd_qid),
      .i_qstat_rd_valid     (qstat_resp_valid),
      .i_qstat_rd_pkts      (qstat_pkts),
      .i_qstat_rd_state     (qstat_state),
      .i_dram_cells_class   (dram_cells_class),
      .o_stats_rd_valid     (stats_rd_valid),
      .i_stats_rd_ready     (stats_rd_ready),
      .o_stats_rd_qid       (stats_rd_qid),
      .o_stats_rd_word      (stats_rd_word),
      .o_stats_rd_restart   (stats_rd_restart),
      .i_stats_rd_resp_valid(stats_rd_resp_valid),
      .i_stats_rd_data      (stats_rd_data)
  );

  sht_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done),
      .i_in_tvalid     (i_in_tvalid),
      .o_in_tready     (o_in_tready),
      .i_in_tdata      (i_in_tdata),
      .i_in_tkeep      (i_in_tkeep),
      .i_in_tlast      (i_in_tlast),
      .i_in_tuser      (i_in_tuser),
      .o_pkt_req_valid (pkt_req_valid),
      .o_pkt_req       (pkt_req),
      .i_pkt_req_ready (pkt_req_ready),
      .i_pkt_dec_valid (pkt_dec_valid),
      .i_pkt_dec       (pkt_dec),
      .o_cbw_valid     (cbw_valid),
      .i_cbw_ready     (cbw_ready),
      .o_cbw_data      (cbw_data),
      .o_cbw_two       (cbw_two),
      .o_cbw_sop       (cbw_sop),
      .o_cbw_eop       (cbw_eop),
      .o_cbw_refcnt    (cbw_refcnt),
      .o_cbw_last_bytes(cbw_last_bytes),
      .i_cbw_pair_valid(cbw_pair_valid),
      .i_cbw_pair      (cbw_pair),
      .o_end_valid     (pkt_end_valid),
      .o_end           (pkt_end),
      .i_end_ready     (pkt_end_ready),
      .o_len_err       (len_err),
      .o_qid_err       (qid_err)
  );

  sht_mcast #(
      .QID_COPIES(sht_admit_pkg::ADM_QID_COPIES)
  ) u_mcast (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pkt_req_valid   (pkt_req_valid),
      .i_pkt_req         (pkt_req),
      .o_pkt_req_ready   (pkt_req_ready),
      .o_pkt_dec_valid   (pkt_dec_valid),
      .o_pkt_dec         (pkt_dec),
      .i_end_valid       (pkt_end_valid),
      .i_end             (pkt_end),
      .o_end_ready       (pkt_end_ready),
      .o_mcast_rd_valid  (mcast_rd_valid),
      .o_mcast_rd_group  (mcast_rd_group),
      .i_mcast_copy_valid(mcast_copy_valid),
      .i_mcast_copy_qid  (mcast_copy_qid),
      .o_adm_req_valid   (adm_req_valid),
      .o_adm_req         (adm_req),
      .o_adm_req_qid_copy(adm_req_qid_copy),
      .i_adm_req_ready   (adm_req_ready),
      .i_adm_dec_valid   (adm_dec_valid),
      .i_adm_dec         (adm_dec),
      .o_rel_valid       (mcast_rel_valid),
      .o_rel             (mcast_rel),
      .i_rel_ready       (mcast_rel_ready),
      .o_cnt_set_valid   (mcast_cnt_set_valid),
      .o_cnt_set_cell    (mcast_cnt_set_cell),
      .o_cnt_set_copies  (mcast_cnt_set_copies),
      .i_cnt_set_ready   (mcast_cnt_set_ready),
      .o_enq_valid       (enq_valid),
      .o_enq             (enq),
      .i_enq_ready       (enq_ready),
      .o_mcast_discard   (mcast_discard)
  );

  sht_admit u_admit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_glb_cfg          (glb_cfg),
      .i_iclass_cfg       (iclass_cfg),
      .i_wred_cfg         (wred_cfg),
      .i_refill_pool_size (refill_pool_size),
      .o_qcfg_rd_valid    (qcfg_rd_valid[QRD_ADMIT]),
      .o_qcfg_rd_qid      (qcfg_rd_qid[QRD_ADMIT]),
      .i_qcfg             (qcfg[QRD_ADMIT]),
      .i_req_valid        (adm_req_valid),
      .i_req              (adm_req),
      .i_req_qid_copy     (adm_req_qid_copy),
      .o_req_ready        (adm_req_ready),
      .o_dec_valid        (adm_dec_valid),
      .o_dec              (adm_dec),
      .i_rel_launch_valid (launch_rel_valid),
      .i_rel_launch       (launch_rel),
      .i_cls_rel_valid    (cls_rel_valid),
      .i_cls_rel          (cls_rel),
      .i_rel_misc_valid   (mcast_rel_valid),
      .i_rel_misc         (mcast_rel),
      .o_rel_misc_ready   (mcast_rel_ready),
      .i_rel_spill_valid  (spill_rel_valid),
      .i_rel_spill        (spill_rel),
      .o_rel_spill_ready  (spill_rel_ready),
      .i_rfe_valid        (rfe_valid),
      .o_rfe_ready        (rfe_ready),
      .i_rfe              (rfe),
      .o_rsv_resp_valid   (rsv_resp_valid),
      .o_rsv_ok           (rsv_ok),
      .i_occ_rd_valid     (occ_rd_valid),
      .i_occ_rd_qid       (occ_rd_qid),
      .o_occ_rd_ready     (occ_rd_ready),
      .o_occ_resp_valid   (occ_resp_valid),
      .o_occ_onchip       (occ_onchip),
      .o_occ_dram         (occ_dram),
      .o_dram_cells_class (dram_cells_class),
      .o_dram_lost        (dram_lost),
      .o_dram_lost_set    (dram_lost_set),
      .o_xoff             (xoff),
      .o_pool_used        (pool_used),
      .o_refill_used      (refill_used),
      .o_iclass_shared    (iclass_shared),
      .o_iclass_hdrm      (iclass_hdrm),
      .o_desc_used        (desc_used),
      .i_cnt_rd_valid     (cnt_rd_valid),
      .i_cnt_rd_qid       (cnt_rd_qid),
      .o_cnt_rd_ready     (cnt_rd_ready),
      .o_cnt_rd_resp_valid(cnt_rd_resp_valid),
      .o_cnt_rd_onchip    (cnt_rd_onchip),
      .o_cnt_rd_min       (cnt_rd_min),
      .o_cnt_rd_dram      (cnt_rd_dram),
      .o_drop_valid       (drop_valid),
      .o_drop_qid         (drop_qid),
      .o_drop_lossless    (drop_lossless),
      .o_mark_valid       (mark_valid),
      .o_mark_qid         (mark_qid),
      .o_occ_evt_valid    (occ_evt_valid),
      .o_occ_evt_qid      (occ_evt_qid),
      .o_occ_evt_cells    (occ_evt_cells),
      .o_occ_rsv_valid    (occ_rsv_valid),
      .o_occ_rsv_qid      (occ_rsv_qid),
      .o_occ_rsv_cells    (occ_rsv_cells),
      .o_init_done        (admit_init_done)
  );

  sht_cellbuf u_cellbuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_inw_valid     (cbw_valid),
      .o_inw_ready     (cbw_ready),
      .i_inw_data      (cbw_data),
      .i_inw_two       (cbw_two),
      .i_inw_sop       (cbw_sop),
      .i_inw_eop       (cbw_eop),
      .i_inw_refcnt    (cbw_refcnt),
      .i_inw_last_bytes(cbw_last_bytes),
      .o_inw_pair_valid(cbw_pair_valid),
      .o_inw_pair      (cbw_pair),
      .i_dqr_valid     (dqr_valid),
      .o_dqr_ready     (dqr_ready),
      .i_dqr_pair      (dqr_pair),
      .i_dqr_tag       (dqr_tag),
      .o_dqd_valid     (dqd_valid),
      .o_dqd_data      (dqd_data),
      .o_dql_valid     (dql_valid),
      .o_dql_next      (dql_next),
      .o_dqd_tag       (dqd_tag),
      .i_spr_valid     (spr_valid),
      .o_spr_ready     (spr_ready),
      .i_spr_cell      (spr_cell),
      .o_spd_valid     (spd_valid),
      .o_spd_data      (spd_data),
      .o_spd_meta      (spd_meta),
      .i_rfw_valid     (rfw_valid),
      .o_rfw_ready     (rfw_ready),
      .i_rfw_data      (rfw_data),
      .i_rfw_mate      (rfw_mate),
      .i_rfw_mate_valid(rfw_mate_valid),
      .o_rfw_cell      (rfw_cell),
      .i_lnk_valid     (lnk_valid),
      .o_lnk_ready     (lnk_ready),
      .i_lnk_pair      (lnk_pair),
      .i_lnk_next      (lnk_next),
      .i_rff_valid     (rff_valid),
      .o_rff_ready     (rff_ready),
      .i_rff_cell      (rff_cell),
      .o_rff_next_valid(rff_next_valid),
      .o_rff_next      (rff_next),
      .o_free_cells    (free_cells),
      .o_init_done     (cellbuf_init_done)
  );

  sht_qm u_qm (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enq_valid        (enq_valid),
      .o_enq_ready        (enq_ready),
      .i_enq              (enq),
      .i_launch_valid     (sched_launch_valid),
      .i_launch_qid       (sched_launch_qid),
      .i_launch_port      (sched_launch_port),
      .i_launch_copy_valid(sched_launch_copy_valid),
      .i_launch_copy_qid  (sched_launch_copy_qid),
      .o_launch_valid     (qm_launch_valid),
      .o_launch           (qm_launch),
      .o_rel_valid        (qm_rel_valid),
      .o_rel              (qm_rel),
      .o_rel_mcast        (qm_rel_mcast),
      .o_rel_head         (qm_rel_head),
      .o_evt_enq_valid    (evt_enq_valid),
      .o_evt_enq          (evt_enq),
      .o_evt_deq_valid    (evt_deq_valid),
      .o_evt_deq          (evt_deq),
      .o_hcnt_valid       (hcnt_valid),
      .o_hcnt_qid         (hcnt_qid),
      .o_hcnt_cells       (hcnt_cells),
      .i_stat_rd_valid    (qstat_rd_valid),
      .i_stat_rd_qid      (qstat_rd_qid),
      .o_stat_rd_valid    (qstat_resp_valid),
      .o_stat_rd_pkts     (qstat_pkts),
      .o_stat_rd_state    (qstat_state),
      .i_dram_room        (dram_room),
      .o_mig_evt_valid    (mig_evt_valid),
      .o_mig_evt          (mig_evt),
      .i_mig_cmd_valid    (mig_cmd_valid),
      .o_mig_cmd_ready    (mig_cmd_ready),
      .i_mig_cmd          (mig_cmd),
      .i_sp_req_valid     (sp_req_valid),
      .o_sp_req_ready     (sp_req_ready),
      .i_sp_req           (sp_req),
      .i_sp_stop          (sp_stop),
      .o_sp_ack_valid     (sp_ack_valid),
      .o_sp_ack           (sp_ack),
      .o_sp_resp_valid    (sp_resp_valid),
      .o_sp_resp          (sp_resp),
      .i_lossless         (glb_cfg.lossless),
      .i_rfa_valid        (rfa_valid),
      .o_rfa_ready        (rfa_ready),
      .i_rfa              (rfa),
      .o_desc_free        (),
      .o_init_done        (qm_init_done)
  );

  sht_mcast_count u_mcast_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_set_valid (mcast_cnt_set_valid),
      .i_set_cell  (mcast_cnt_set_cell),
      .i_set_copies(mcast_cnt_set_copies),
      .o_set_ready (mcast_cnt_set_ready),
      .i_rel_valid (qm_rel_valid),
      .i_rel       (qm_rel),
      .i_rel_mcast (qm_rel_mcast),
      .i_rel_head  (qm_rel_head),
      .o_rel_valid (launch_rel_valid),
      .o_rel       (launch_rel),
      .o_cls_valid (cls_rel_valid),
      .o_cls       (cls_rel)
  );

  sht_spill u_spill (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_glb_cfg          (glb_cfg),
      .o_qcfg_rd_valid    (qcfg_rd_valid[QRD_SPILL]),
      .o_qcfg_rd_qid      (qcfg_rd_qid[QRD_SPILL]),
      .i_qcfg             (qcfg[QRD_SPILL]),
      .o_occ_rd_valid     (occ_rd_valid),
      .o_occ_rd_qid       (occ_rd_qid),
      .i_occ_rd_ready     (occ_rd_ready),
      .i_occ_resp_valid   (occ_resp_valid),
      .i_occ_onchip       (occ_onchip),
      .i_occ_dram         (occ_dram),
      .i_mig_evt_valid    (mig_evt_valid),
      .i_mig_evt          (mig_evt),
      .o_mig_cmd_valid    (mig_cmd_valid),
      .i_mig_cmd_ready    (mig_cmd_ready),
      .o_mig_cmd          (mig_cmd),
      .o_sp_req_valid     (sp_req_valid),
      .i_sp_req_ready     (sp_req_ready),
      .o_sp_req           (sp_req),
      .o_sp_stop          (sp_stop),
      .i_sp_resp_valid    (sp_resp_valid),
      .i_sp_ack_valid     (sp_ack_valid),
      .i_sp_ack           (sp_ack),
      .i_sp_resp          (sp_resp),
      .o_spr_valid        (spr_valid),
      .i_spr_ready        (spr_ready),
      .o_spr_cell         (spr_cell),
      .i_spd_valid        (spd_valid),
      .i_spd_data         (spd_data),
      .i_spd_meta         (spd_meta),
      .o_alloc_req        (alloc_req),
      .i_alloc_done       (alloc_done),
      .i_alloc_ok         (alloc_ok),
      .i_alloc_blk        (alloc_blk),
      .o_free_valid       (free_sp_valid),
      .i_free_ready       (free_sp_ready),
      .o_free_blk         (free_sp_blk),
      .o_seg_start_valid  (seg_start_valid),
      .o_seg_start        (seg_start),
      .o_blk_written_valid(blk_written_valid),
      .o_blk_written_qid  (blk_written_qid),
      .i_blk_done_valid   (blk_done_valid),
      .i_blk_done_qid     (blk_done_qid),
      .i_abandon_req_valid(abandon_req_valid),
      .i_abandon_req_qid  (abandon_req_qid),
      .o_abandon_valid    (abandon_valid),
      .o_abandon_qid      (abandon_qid),
      .o_abandon_pkts     (abandon_pkts),
      .i_abandon_pend     (abandon_pend),
      .o_wr_err_valid     (wr_err_valid),
      .o_wr_err_qid       (wr_err_qid),
      .o_sp_work          (sp_work),
      .o_sp_pend          (sp_pend),
      .i_sp_grant_valid   (sp_grant_valid),
      .i_sp_grant_qid     (sp_grant_qid),
      .o_sp_result_valid  (sp_result_valid),
      .o_sp_result_used   (sp_result_used),
      .o_aw_valid         (sp_aw_valid),
      .i_aw_ready         (sp_aw_ready),
      .o_aw_id            (sp_aw_id),
      .o_aw_addr          (sp_aw_addr),
      .o_w_valid          (sp_w_valid),
      .i_w_ready          (sp_w_ready),
      .o_w_data           (sp_w_data),
      .o_w_last           (sp_w_last),
      .i_b_valid          (sp_b_valid),
      .i_b_id             (sp_b_id),
      .i_b_resp           (sp_b_resp),
      .o_bresp_err        (sp_bresp_err),
      .o_lost_blocks      (sp_lost_blocks),
      .o_dram_lost        (sp_dram_lost),
      .o_rel_valid        (spill_rel_valid),
      .i_rel_ready        (spill_rel_ready),
      .o_rel              (spill_rel)
  );

  sht_refill u_refill (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_glb_cfg          (glb_cfg),
      .i_refill_pool_size (refill_pool_size),
      .i_refill_used      (refill_used),
      .o_qcfg_rd_valid    (qcfg_rd_valid[QRD_REFILL]),
      .o_qcfg_rd_qid      (qcfg_rd_qid[QRD_REFILL]),
      .i_qcfg             (qcfg[QRD_REFILL]),
      .i_hcnt_valid       (hcnt_valid),
      .i_hcnt_qid         (hcnt_qid),
      .i_hcnt_cells       (hcnt_cells),
      .i_evt_deq_valid    (evt_deq_valid),
      .i_evt_deq          (evt_deq),
      .o_rfa_valid        (rfa_valid),
      .i_rfa_ready        (rfa_ready),
      .o_rfa              (rfa),
      .o_rfw_valid        (rfw_valid),
      .i_rfw_ready        (rfw_ready),
      .o_rfw_data         (rfw_data),
      .o_rfw_mate         (rfw_mate),
      .o_rfw_mate_valid   (rfw_mate_valid),
      .i_rfw_cell         (rfw_cell),
      .o_lnk_valid        (lnk_valid),
      .i_lnk_ready        (lnk_ready),
      .o_lnk_pair         (lnk_pair),
      .o_lnk_next         (lnk_next),
      .o_rff_valid        (rff_valid),
      .i_rff_ready        (rff_ready),
      .o_rff_cell         (rff_cell),
      .i_rff_next_valid   (rff_next_valid),
      .i_rff_next         (rff_next),
      .i_seg_start_valid  (seg_start_valid),
      .i_seg_start        (seg_start),
      .i_blk_written_valid(blk_written_valid),
      .i_blk_written_qid  (blk_written_qid),
      .o_blk_done_valid   (blk_done_valid),
      .o_blk_done_qid     (blk_done_qid),
      .o_abandon_req_valid(abandon_req_valid),
      .o_abandon_req_qid  (abandon_req_qid),
      .i_abandon_valid    (abandon_valid),
      .i_abandon_qid      (abandon_qid),
      .i_abandon_pkts     (abandon_pkts),
      .o_abandon_pend     (abandon_pend),
      .i_wr_err_valid     (wr_err_valid),
      .i_wr_err_qid       (wr_err_qid),
      .o_free_valid       (free_rf_valid),
      .i_free_ready       (free_rf_ready),
      .o_free_blk         (free_rf_blk),
      .o_rf_work          (rf_work),
      .o_rf_pend          (rf_pend),
      .i_rf_grant_valid   (rf_grant_valid),
      .i_rf_grant_qid     (rf_grant_qid),
      .o_rf_result_valid  (rf_result_valid),
      .o_rf_result_used   (rf_result_used),
      .o_ar_valid         (rf_ar_valid),
      .i_ar_ready         (rf_ar_ready),
      .o_ar_id            (rf_ar_id),
      .o_ar_addr          (rf_ar_addr),
      .o_ar_cancel        (rf_ar_cancel),
      .i_ar_drop_valid    (rf_ar_drop_valid),
      .i_ar_drop_id       (rf_ar_drop_id),
      .i_r_valid          (rf_r_valid),
      .o_r_ready          (rf_r_ready),
      .i_r_id             (rf_r_id),
      .i_r_data           (rf_r_data),
      .i_r_resp           (rf_r_resp),
      .i_r_last           (rf_r_last),
      .o_rfe_valid        (rfe_valid),
      .i_rfe_ready        (rfe_ready),
      .o_rfe              (rfe),
      .i_rsv_resp_valid   (rsv_resp_valid),
      .i_rsv_ok           (rsv_ok),
      .o_rresp_err        (rf_rresp_err),
      .o_lost_blocks      (rf_lost_blocks),
      .o_seg_drop_valid   (seg_drop_valid),
      .o_seg_drop_qid     (seg_drop_qid),
      .o_seg_drop_pkts    (seg_drop_pkts)
  );

  sht_dram_blk u_dram_blk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_glb_cfg      (glb_cfg),
      .i_commit       (commit),
      .i_init_done    (init_done),
      .i_alloc_req    (alloc_req),
      .o_alloc_done   (alloc_done),
      .o_alloc_ok     (alloc_ok),
      .o_alloc_blk    (alloc_blk),
      .i_free_sp_valid(free_sp_valid),
      .o_free_sp_ready(free_sp_ready),
      .i_free_sp_blk  (free_sp_blk),
      .i_free_rf_valid(free_rf_valid),
      .o_free_rf_ready(free_rf_ready),
      .i_free_rf_blk  (free_rf_blk),
      .o_room         (dram_room),
      .o_aw_valid     (bk_aw_valid),
      .i_aw_ready     (bk_aw_ready),
      .o_aw_addr      (bk_aw_addr),
      .o_w_valid      (bk_w_valid),
      .i_w_ready      (bk_w_ready),
      .o_w_data       (bk_w_data),
      .o_w_last       (bk_w_last),
      .i_b_valid      (bk_b_valid),
      .i_b_resp       (bk_b_resp),
      .o_ar_valid     (bk_ar_valid),
      .i_ar_ready     (bk_ar_ready),
      .o_ar_addr      (bk_ar_addr),
      .i_r_valid      (bk_r_valid),
      .i_r_data       (bk_r_data),
      .i_r_resp       (bk_r_resp),
      .i_r_last       (bk_r_last),
      .o_pool_empty   (bk_pool_empty),
      .o_bresp_err    (bk_bresp_err),
      .o_rresp_err    (bk_rresp_err),
      .o_lost_blocks  (bk_lost_blocks),
      .o_free_blocks  (bk_free_blocks)
  );

  sht_dram_arb u_dram_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (init_done),
      .i_commit         (commit),
      .o_qcfg_rd_valid  (qcfg_rd_valid[QRD_ARB]),
      .o_qcfg_rd_qid    (qcfg_rd_qid[QRD_ARB]),
      .i_qcfg           (qcfg[QRD_ARB]),
      .i_rf_work        (rf_work),
      .i_sp_work        (sp_work),
      .i_rf_pend        (rf_pend),
      .i_sp_pend        (sp_pend),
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
      .o_axi_awvalid    (o_axi_awvalid),
      .i_axi_awready    (i_axi_awready),
      .o_axi_awid       (o_axi_awid),
      .o_axi_awaddr     (o_axi_awaddr),
      .o_axi_awlen      (o_axi_awlen),
      .o_axi_awsize     (o_axi_awsize),
      .o_axi_awburst    (o_axi_awburst),
      .o_axi_wvalid     (o_axi_wvalid),
      .i_axi_wready     (i_axi_wready),
      .o_axi_wdata      (o_axi_wdata),
      .o_axi_wstrb      (o_axi_wstrb),
      .o_axi_wlast      (o_axi_wlast),
      .i_axi_bvalid     (i_axi_bvalid),
      .o_axi_bready     (o_axi_bready),
      .i_axi_bid        (i_axi_bid),
      .i_axi_bresp      (i_axi_bresp),
      .o_axi_arvalid    (o_axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .o_axi_arid       (o_axi_arid),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .i_axi_rvalid     (i_axi_rvalid),
      .o_axi_rready     (o_axi_rready),
      .i_axi_rid        (i_axi_rid),
      .i_axi_rdata      (i_axi_rdata),
      .i_axi_rresp      (i_axi_rresp),
      .i_axi_rlast      (i_axi_rlast)
  );

  sht_sched #(
      .LAUNCH_COPIES(sht_qm_pkg::LAUNCH_COPIES)
  ) u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_eclass_cfg       (eclass_cfg),
      .i_port_cfg         (port_cfg),
      .i_lossless         (glb_cfg.lossless),
      .i_commit           (commit),
      .i_mode_valid       (qcfg_shadow_valid),
      .i_mode_qid         (qcfg_shadow_qid),
      .i_mode             (qcfg_shadow),
      .i_evt_enq_valid    (evt_enq_valid),
      .i_evt_enq          (evt_enq),
      .i_evt_deq_valid    (evt_deq_valid),
      .i_evt_deq          (evt_deq),
      .o_qcfg_rd_valid    (qcfg_rd_valid[QRD_SCHED]),
      .o_qcfg_rd_qid      (qcfg_rd_qid[QRD_SCHED]),
      .i_qcfg             (qcfg[QRD_SCHED]),
      .o_launch_valid     (sched_launch_valid),
      .o_launch_qid       (sched_launch_qid),
      .o_launch_port      (sched_launch_port),
      .o_launch_copy_valid(sched_launch_copy_valid),
      .o_launch_copy_qid  (sched_launch_copy_qid),
      .i_deq_room         (deq_room),
      .i_beat_sent        (deq_beat_sent),
      .i_credit_return    (i_credit_return),
      .i_pause            (i_pfc_pause)
  );

  sht_deq #(
      .LAUNCH_LAT(QM_LAUNCH_LAT)
  ) u_deq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sched_launch_valid(sched_launch_valid),
      .i_sched_launch_port (sched_launch_port),
      .o_ready             (deq_room),
      .o_beat_sent         (deq_beat_sent),
      .i_launch_valid      (qm_launch_valid),
      .i_launch            (qm_launch),
      .o_dqr_valid         (dqr_valid),
      .i_dqr_ready         (dqr_ready),
      .o_dqr_pair          (dqr_pair),
      .o_dqr_tag           (dqr_tag),
      .i_dqd_valid         (dqd_valid),
      .i_dqd_data          (dqd_data),
      .i_dql_valid         (dql_valid),
      .i_dql_next          (dql_next),
      .i_dqd_tag           (dqd_tag),
      .o_eg_tvalid         (o_eg_tvalid),
      .i_eg_tready         (i_eg_tready),
      .o_eg_tdata          (o_eg_tdata),
      .o_eg_tkeep          (o_eg_tkeep),
      .o_eg_tlast          (o_eg_tlast),
      .o_eg_tdest          (o_eg_tdest),
      .o_eg_tuser          (o_eg_tuser),
      .o_pkt_valid         (pkt_valid),
      .o_pkt_qid           (pkt_qid),
      .o_pkt_bytes         (pkt_bytes)
  );

  sht_stats u_stats (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (stats_init_done),
      .i_pkt_valid     (pkt_valid),
      .i_pkt_qid       (pkt_qid),
      .i_pkt_bytes     (pkt_bytes),
      .i_drop_valid    (drop_valid),
      .i_drop_qid      (drop_qid),
      .i_mark_valid    (mark_valid),
      .i_mark_qid      (mark_qid),
      .i_occ_valid     (occ_evt_valid),
      .i_occ_qid       (occ_evt_qid),
      .i_occ_cells     (occ_evt_cells),
      .i_rsv_valid     (occ_rsv_valid),
      .i_rsv_qid       (occ_rsv_qid),
      .i_rsv_cells     (occ_rsv_cells),
      .i_seg_drop_valid(seg_drop_valid),
      .i_seg_drop_qid  (seg_drop_qid),
      .i_seg_drop_pkts (seg_drop_pkts),
      .i_pool_used     (pool_used),
      .i_pool_size     (glb_cfg.pool_size),
      .i_rd_valid      (stats_rd_valid),
      .o_rd_ready      (stats_rd_ready),
      .i_rd_qid        (stats_rd_qid),
      .i_rd_word       (stats_rd_word),
      .i_rd_restart    (stats_rd_restart),
      .o_rd_resp_valid (stats_rd_resp_valid),
      .o_rd_data       (stats_rd_data),
      .o_watermark     (watermark),
      .o_counter_wrap  (counter_wrap)
  );

  assign o_pfc_xoff = xoff & {NUM_ICLASS{i_rst_n}};

`ifndef SYNTHESIS
  a_no_ingress_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !o_in_tready);
  a_axi_idle_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid);
  a_axi_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_bready && !o_axi_rready && !o_in_tready);
  a_xoff_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_pfc_xoff == '0);
`endif

endmodule
