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
  logic adm_req_ready;
  logic adm_dec_valid;
  adm_dec_t adm_dec;
  logic [NUM_QCFG_RD-1:0] qcfg_rd_valid;
  qid_t qcfg_rd_qid[NUM_QCFG_RD];
  qcfg_t qcfg[NUM_QCFG_RD];
  logic ing_rel_valid;
  adm_rel_t ing_rel;
  logic ing_rel_ready;
  logic qm_rel_valid;
  adm_rel_t qm_rel;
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
  logic drop_valid;
  qid_t drop_qid;
  logic drop_lossless;
  logic mark_valid;
  qid_t mark_qid;
  logic admit_init_done;

  // ingress
  logic len_err;
  logic qid_err;
  logic mcast_discard;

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
  pair_t dqd_next;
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
  logic qm_launch_valid;
  launch_t qm_launch;
  logic qstat_rd_valid;
  qid_t qstat_rd_qid;
  logic qstat_resp_valid;
  logic [CELL_CNT_W-1:0] qstat_pkts;
  mig_state_e qstat_state;
  logic [CELL_CNT_W-1:0] desc_free;
  logic qm_init_done;

  // scheduler and dequeue
  logic sched_launch_valid;
  qid_t sched_launch_qid;
  port_t sched_launch_port;
  logic [NUM_PORTS-1:0] deq_port_ready;
  logic pkt_valid;
  qid_t pkt_qid;
  pkt_bytes_t pkt_bytes;

  sht_regs u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pready       (o_apb_pready),
      .o_apb_pslverr      (o_apb_pslverr),
      .o_irq              (o_irq),
      .o_glb_cfg          (glb_cfg),
      .o_iclass_cfg       (iclass_cfg),
      .o_eclass_cfg       (eclass_cfg),
      .o_port_cfg         (port_cfg),
      .o_wred_cfg         (wred_cfg),
      .o_refill_pool_size (refill_pool_size),
      .o_commit           (commit),
      .i_qcfg_rd_valid    (qcfg_rd_valid),
      .i_qcfg_rd_qid      (qcfg_rd_qid),
      .o_qcfg             (qcfg),
      .i_mcast_rd_valid   (1'b0),
      .i_mcast_rd_group   ('0),
      .o_mcast_copy_valid (),
      .o_mcast_copy_qid   (),
      .i_init_done_units  ({admit_init_done, qm_init_done, cellbuf_init_done}),
      .o_init_done        (init_done),
      .i_pool_used        (pool_used),
      .i_refill_used      (refill_used),
      .i_iclass_shared    (iclass_shared),
      .i_iclass_hdrm      (iclass_hdrm),
      .i_desc_used        (desc_used),
      .i_free_cells       (free_cells),
      .i_len_err          (len_err),
      .i_qid_err          (qid_err),
      .i_mcast_discard    (mcast_discard),
      .i_lossless_drop    (drop_valid && drop_lossless),
      .i_bresp_err        (1'b0),
      .i_rresp_err        (1'b0),
      .i_dram_pool_empty  (1'b0),
      .i_dram_lost        (1'b0),
      .i_dram_lost_block  (1'b0),
      .i_watermark        (1'b0),
      .o_cnt_rd_valid     (cnt_rd_valid),
      .o_cnt_rd_qid       (cnt_rd_qid),
      .i_cnt_rd_ready     (cnt_rd_ready),
      .i_cnt_rd_resp_valid(cnt_rd_resp_valid),
      .i_cnt_rd_onchip    (cnt_rd_onchip),
      .i_cnt_rd_min       (cnt_rd_min),
      .o_qstat_rd_valid   (qstat_rd_valid),
      .o_qstat_rd_qid     (qstat_rd_qid),
      .i_qstat_rd_valid   (qstat_resp_valid),
      .i_qstat_rd_pkts    (qstat_pkts),
      .i_qstat_rd_state   (qstat_state),
      .i_dram_cells_class ('{default: '0})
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
      .o_adm_req_valid (adm_req_valid),
      .o_adm_req       (adm_req),
      .i_adm_req_ready (adm_req_ready),
      .i_adm_dec_valid (adm_dec_valid),
      .i_adm_dec       (adm_dec),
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
      .o_enq_valid     (enq_valid),
      .o_enq           (enq),
      .i_enq_ready     (enq_ready),
      .o_rel_valid     (ing_rel_valid),
      .o_rel           (ing_rel),
      .i_rel_ready     (ing_rel_ready),
      .o_len_err       (len_err),
      .o_qid_err       (qid_err),
      .o_mcast_discard (mcast_discard)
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
      .o_req_ready        (adm_req_ready),
      .o_dec_valid        (adm_dec_valid),
      .o_dec              (adm_dec),
      .i_rel_launch_valid (qm_rel_valid),
      .i_rel_launch       (qm_rel),
      .i_rel_misc_valid   (ing_rel_valid),
      .i_rel_misc         (ing_rel),
      .o_rel_misc_ready   (ing_rel_ready),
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
      .o_drop_valid       (drop_valid),
      .o_drop_qid         (drop_qid),
      .o_drop_lossless    (drop_lossless),
      .o_mark_valid       (mark_valid),
      .o_mark_qid         (mark_qid),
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
      .o_dqd_next      (dqd_next),
      .o_dqd_tag       (dqd_tag),
      .i_spr_valid     (1'b0),
      .o_spr_ready     (),
      .i_spr_cell      ('0),
      .o_spd_valid     (),
      .o_spd_data      (),
      .o_spd_meta      (),
      .i_rfw_valid     (1'b0),
      .o_rfw_ready     (),
      .i_rfw_data      ('0),
      .i_rfw_mate      ('0),
      .i_rfw_mate_valid(1'b0),
      .o_rfw_cell      (),
      .i_lnk_valid     (1'b0),
      .o_lnk_ready     (),
      .i_lnk_pair      ('0),
      .i_lnk_next      ('0),
      .o_free_cells    (free_cells),
      .o_init_done     (cellbuf_init_done)
  );

  sht_qm u_qm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enq_valid    (enq_valid),
      .o_enq_ready    (enq_ready),
      .i_enq          (enq),
      .i_launch_valid (sched_launch_valid),
      .i_launch_qid   (sched_launch_qid),
      .i_launch_port  (sched_launch_port),
      .o_launch_valid (qm_launch_valid),
      .o_launch       (qm_launch),
      .o_rel_valid    (qm_rel_valid),
      .o_rel          (qm_rel),
      .o_evt_enq_valid(evt_enq_valid),
      .o_evt_enq      (evt_enq),
      .o_evt_deq_valid(evt_deq_valid),
      .o_evt_deq      (evt_deq),
      .i_stat_rd_valid(qstat_rd_valid),
      .i_stat_rd_qid  (qstat_rd_qid),
      .o_stat_rd_valid(qstat_resp_valid),
      .o_stat_rd_pkts (qstat_pkts),
      .o_stat_rd_state(qstat_state),
      .o_desc_free    (desc_free),
      .o_init_done    (qm_init_done)
  );

  sht_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eclass_cfg   (eclass_cfg),
      .i_port_cfg     (port_cfg),
      .i_lossless     (glb_cfg.lossless),
      .i_commit       (commit),
      .i_evt_enq_valid(evt_enq_valid),
      .i_evt_enq      (evt_enq),
      .i_evt_deq_valid(evt_deq_valid),
      .i_evt_deq      (evt_deq),
      .o_qcfg_rd_valid(qcfg_rd_valid[QRD_SCHED]),
      .o_qcfg_rd_qid  (qcfg_rd_qid[QRD_SCHED]),
      .i_qcfg         (qcfg[QRD_SCHED]),
      .o_launch_valid (sched_launch_valid),
      .o_launch_qid   (sched_launch_qid),
      .o_launch_port  (sched_launch_port),
      .i_deq_ready    (deq_port_ready),
      .i_credit_return(i_credit_return),
      .i_pause        (i_pfc_pause)
  );

  sht_deq #(
      .LAUNCH_LAT(QM_LAUNCH_LAT)
  ) u_deq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sched_launch_valid(sched_launch_valid),
      .i_sched_launch_port (sched_launch_port),
      .o_port_ready        (deq_port_ready),
      .i_launch_valid      (qm_launch_valid),
      .i_launch            (qm_launch),
      .o_dqr_valid         (dqr_valid),
      .i_dqr_ready         (dqr_ready),
      .o_dqr_pair          (dqr_pair),
      .o_dqr_tag           (dqr_tag),
      .i_dqd_valid         (dqd_valid),
      .i_dqd_data          (dqd_data),
      .i_dqd_next          (dqd_next),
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

  assign o_pfc_xoff = xoff;

  // per-queue configuration ports of the units not built yet
  for (genvar r = 0; r < NUM_QCFG_RD; r++) begin : g_qcfg_idle
    if (r != QRD_ADMIT && r != QRD_SCHED) begin : g_idle
      assign qcfg_rd_valid[r] = 1'b0;
      assign qcfg_rd_qid[r] = '0;
    end
  end

  // dram master idle until spill and refill are built
  assign o_axi_awvalid = 1'b0;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = 8'd7;
  assign o_axi_awsize = 3'd6;
  assign o_axi_awburst = 2'b01;
  assign o_axi_wvalid = 1'b0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = 1'b0;
  assign o_axi_bready = i_rst_n && init_done;
  assign o_axi_arvalid = 1'b0;
  assign o_axi_arid = '0;
  assign o_axi_araddr = '0;
  assign o_axi_arlen = 8'd7;
  assign o_axi_arsize = 3'd6;
  assign o_axi_arburst = 2'b01;
  assign o_axi_rready = i_rst_n && init_done;

`ifndef SYNTHESIS
  a_no_ingress_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> !o_in_tready);
  a_axi_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_axi_awvalid && !o_axi_arvalid);
  a_axi_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_bready && !o_axi_rready && !o_in_tready);
`endif

endmodule
