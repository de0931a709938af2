module sht_spill
  import sht_pkg::*;
  import sht_cellbuf_pkg::cell_link_t;
  import sht_spill_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    // only the spill enable and the base are read
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t i_glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // per-queue configuration
    output logic  o_qcfg_rd_valid,
    output qid_t  o_qcfg_rd_qid,
    input  qcfg_t i_qcfg,

    // occupancy from admission
    output logic      o_occ_rd_valid,
    output qid_t      o_occ_rd_qid,
    input  logic      i_occ_rd_ready,
    input  logic      i_occ_resp_valid,
    input  cell_cnt_t i_occ_onchip,
    input  cell_cnt_t i_occ_dram,

    // queue manager
    input  logic     i_mig_evt_valid,
    input  mig_evt_t i_mig_evt,
    output logic     o_mig_cmd_valid,
    input  logic     i_mig_cmd_ready,
    output mig_cmd_t o_mig_cmd,
    output logic     o_sp_req_valid,
    input  logic     i_sp_req_ready,
    output sp_req_t  o_sp_req,
    output logic     o_sp_stop,
    input  logic     i_sp_ack_valid,
    input  sp_ack_t  i_sp_ack,
    input  logic     i_sp_resp_valid,
    input  sp_resp_t i_sp_resp,

    // cell buffer spill read
    output logic                         o_spr_valid,
    input  logic                         i_spr_ready,
    output cell_id_t                     o_spr_cell,
    input  logic                         i_spd_valid,
    input  logic       [CELL_DATA_W-1:0] i_spd_data,
    input  cell_link_t                   i_spd_meta,

    // block manager
    output logic      o_alloc_req,
    input  logic      i_alloc_done,
    input  logic      i_alloc_ok,
    input  dram_blk_t i_alloc_blk,
    output logic      o_free_valid,
    input  logic      i_free_ready,
    output dram_blk_t o_free_blk,

    // refill
    output logic                        o_seg_start_valid,
    output seg_start_t                  o_seg_start,
    output logic                        o_blk_written_valid,
    output qid_t                        o_blk_written_qid,
    input  logic                        i_blk_done_valid,
    input  qid_t                        i_blk_done_qid,
    input  logic                        i_abandon_req_valid,
    input  qid_t                        i_abandon_req_qid,
    output logic                        o_abandon_valid,
    output qid_t                        o_abandon_qid,
    output cell_cnt_t                   o_abandon_pkts,
    input  logic       [NUM_QUEUES-1:0] i_abandon_pend,
    output logic                        o_wr_err_valid,
    output qid_t                        o_wr_err_qid,

    // dram arbiter
    output logic [NUM_QUEUES-1:0] o_sp_work,
    output logic [NUM_QUEUES-1:0] o_sp_pend,
    input  logic                  i_sp_grant_valid,
    input  qid_t                  i_sp_grant_qid,
    output logic                  o_sp_result_valid,
    output logic                  o_sp_result_used,

    // axi write
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output logic [  AXI_ID_W-1:0] o_aw_id,
    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic                  o_w_last,
    input  logic                  i_b_valid,
    input  logic [  AXI_ID_W-1:0] i_b_id,
    input  logic [           1:0] i_b_resp,

    // status
    output logic       o_bresp_err,
    output logic [7:0] o_lost_blocks,
    output logic       o_dram_lost,

    // cells read from the cell buffer, released to admission
    output logic       o_rel_valid,
    input  logic       i_rel_ready,
    output spill_rel_t o_rel
);

  // queue flags
  logic evt_valid_r;
  mig_evt_t evt_r;
  logic [NUM_QUEUES-1:0] start_want;
  logic [NUM_QUEUES-1:0] exit_cand;
  logic [NUM_QUEUES-1:0] abandon_cand;

  logic [NUM_QUEUES-1:0] big;
  logic [NUM_QUEUES-1:0] data;
  logic [NUM_QUEUES-1:0] popped;
  logic [NUM_QUEUES-1:0] refill_idle;
  logic [NUM_QUEUES-1:0] held;

  logic init_done;

  // turn engine wiring
  logic pend_valid;
  qid_t pend_qid;
  logic cont_want;
  logic active_valid;
  qid_t active_qid;
  logic turn_close;
  logic abandon_pick_valid;
  qid_t abandon_pick_qid;
  logic abandon_take;
  qid_t abandon_take_qid;
  logic abandon_pick_take;
  logic turn_op_valid;
  logic turn_op_ready;
  op_e turn_op_kind;
  turn_store_t turn_op_store;
  logic load_valid;
  qstate_t load_entry;
  logic turn_alloc_want;
  logic stage_we;
  logic [SLOT_W:0] stage_addr;
  logic [CELL_DATA_W-1:0] stage_data;
  logic [1:0] buffer_free;
  logic job_valid;
  logic job_ready;
  blk_job_t job;
  logic turn_free_valid;
  logic turn_free_ready;
  dram_blk_t [RING_SLOTS-1:0] turn_free_ring;
  logic [RING_W-1:0] turn_free_ring_n;
  logic abandoned;
  cell_cnt_t abandoned_pkts;
  logic may_pop;
  logic abort;

  // writer wiring
  logic written_valid;
  logic written_ready;
  qid_t written_qid;
  logic err_valid;
  qid_t err_qid;
  logic mark_valid;
  qid_t mark_qid;

  // state wiring
  logic seg_op_valid;
  logic seg_op_ready;
  logic splice_free_valid;
  dram_blk_t [RING_SLOTS-1:0] splice_free_ring;
  logic [RING_W-1:0] splice_free_ring_n;

  logic exit_close_valid;
  qid_t exit_close_qid;

  // blocks: allocation, segment start and returns
  logic start_take;
  qid_t start_take_qid;
  qid_t seg_qid;
  dram_blk_t [RING_SLOTS-1:0] seg_ring;
  logic [RING_W-1:0] seg_ring_n;
  logic seg_ok;
  logic alloc_busy;
  logic turn_alloc_done;
  logic rel_splice_busy;

  sht_spill_blocks u_blocks (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (init_done),
      .i_start_want       (start_want),
      .o_start_take       (start_take),
      .o_start_take_qid   (start_take_qid),
      .o_seg_valid        (seg_op_valid),
      .i_seg_ready        (seg_op_ready),
      .o_seg_qid          (seg_qid),
      .o_seg_ring         (seg_ring),
      .o_seg_ring_n       (seg_ring_n),
      .o_seg_ok           (seg_ok),
      .o_seg_start_valid  (o_seg_start_valid),
      .o_seg_start        (o_seg_start),
      .i_turn_alloc_want  (turn_alloc_want),
      .o_alloc_busy       (alloc_busy),
      .o_turn_alloc_done  (turn_alloc_done),
      .o_alloc_req        (o_alloc_req),
      .i_alloc_done       (i_alloc_done),
      .i_alloc_ok         (i_alloc_ok),
      .i_alloc_blk        (i_alloc_blk),
      .o_free_valid       (o_free_valid),
      .i_free_ready       (i_free_ready),
      .o_free_blk         (o_free_blk),
      .i_splice_free_valid(splice_free_valid),
      .i_splice_ring      (splice_free_ring),
      .i_splice_ring_n    (splice_free_ring_n),
      .o_splice_busy      (rel_splice_busy),
      .i_turn_free_valid  (turn_free_valid),
      .o_turn_free_ready  (turn_free_ready),
      .i_turn_free_ring   (turn_free_ring),
      .i_turn_free_ring_n (turn_free_ring_n)
  );

  // queue flags and commands
  sht_spill_flags u_flags (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_mig_evt_valid    (i_mig_evt_valid),
      .i_mig_evt          (i_mig_evt),
      .o_evt_valid        (evt_valid_r),
      .o_evt              (evt_r),
      .o_mig_cmd_valid    (o_mig_cmd_valid),
      .i_mig_cmd_ready    (i_mig_cmd_ready),
      .o_mig_cmd          (o_mig_cmd),
      .i_active_valid     (active_valid),
      .i_active_qid       (active_qid),
      .i_pend_valid       (pend_valid),
      .i_pend_qid         (pend_qid),
      .i_cont_want        (cont_want),
      .i_turn_close       (turn_close),
      .o_may_pop          (may_pop),
      .o_abort            (abort),
      .i_abandon_take     (abandon_take),
      .i_abandon_take_qid (abandon_take_qid),
      .i_abandoned        (abandoned),
      .o_abandon_cand     (abandon_cand),
      .i_exit_close_valid (exit_close_valid),
      .i_exit_close_qid   (exit_close_qid),
      .i_err_valid        (err_valid),
      .i_err_qid          (err_qid),
      .i_abandon_req_valid(i_abandon_req_valid),
      .i_abandon_req_qid  (i_abandon_req_qid),
      .o_exit_cand        (exit_cand),
      .o_start_want       (start_want),
      .i_start_take       (start_take),
      .i_start_take_qid   (start_take_qid),
      .i_seg_op_valid     (seg_op_valid),
      .i_seg_op_ready     (seg_op_ready),
      .i_seg_qid          (seg_qid),
      .i_seg_ok           (seg_ok),
      .i_rel_splice_busy  (rel_splice_busy),
      .i_big              (big),
      .i_any_cells        (data),
      .i_popped           (popped),
      .i_refill_idle      (refill_idle),
      .i_held             (held),
      .i_abandon_pend     (i_abandon_pend),
      .o_sp_work          (o_sp_work),
      .o_sp_pend          (o_sp_pend)
  );


  // abandon jobs
  sht_spill_pick u_abandon_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_want(abandon_cand),
      .i_enable(1'b1),
      .o_valid(abandon_pick_valid),
      .o_qid(abandon_pick_qid),
      .o_kind(),
      .i_take(abandon_pick_take)
  );

  // exit scan
  sht_spill_exit u_exit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_spill_en      (i_glb_cfg.spill_en),
      .i_cand          (exit_cand),
      .o_qcfg_rd_valid (o_qcfg_rd_valid),
      .o_qcfg_rd_qid   (o_qcfg_rd_qid),
      .i_qcfg          (i_qcfg),
      .o_occ_rd_valid  (o_occ_rd_valid),
      .o_occ_rd_qid    (o_occ_rd_qid),
      .i_occ_rd_ready  (i_occ_rd_ready),
      .i_occ_resp_valid(i_occ_resp_valid),
      .i_occ_onchip    (i_occ_onchip),
      .i_occ_dram      (i_occ_dram),
      .o_close_valid   (exit_close_valid),
      .o_close_qid     (exit_close_qid)
  );

  // segment state
  sht_spill_state u_state (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_init_done         (init_done),
      .i_evt_valid         (evt_valid_r),
      .i_evt               (evt_r),
      .i_written_valid     (written_valid),
      .o_written_ready     (written_ready),
      .i_written_qid       (written_qid),
      .i_done_valid        (i_blk_done_valid),
      .i_done_qid          (i_blk_done_qid),
      .i_turn_valid        (turn_op_valid),
      .o_turn_ready        (turn_op_ready),
      .i_turn_kind         (turn_op_kind),
      .i_turn_qid          (active_qid),
      .i_turn_store        (turn_op_store),
      .i_seg_valid         (seg_op_valid),
      .o_seg_ready         (seg_op_ready),
      .i_seg_qid           (seg_qid),
      .i_seg_ring          (seg_ring),
      .i_seg_ring_n        (seg_ring_n),
      .i_seg_broken        (!seg_ok),
      .o_load_valid        (load_valid),
      .o_load_entry        (load_entry),
      .o_abandon_mark_valid(mark_valid),
      .o_abandon_mark_qid  (mark_qid),
      .o_splice_free_valid (splice_free_valid),
      .o_splice_ring       (splice_free_ring),
      .o_splice_ring_n     (splice_free_ring_n),
      .o_big               (big),
      .o_data              (data),
      .o_popped            (popped),
      .o_refill_idle       (refill_idle),
      .o_held              (held)
  );

  // turns and abandons
  sht_spill_turn u_turn (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_grant_valid     (i_sp_grant_valid),
      .i_grant_qid       (i_sp_grant_qid),
      .i_work            (o_sp_work),
      .o_result_valid    (o_sp_result_valid),
      .o_result_used     (o_sp_result_used),
      .o_busy            (),
      .o_pend_valid      (pend_valid),
      .o_pend_qid        (pend_qid),
      .o_cont_want       (cont_want),
      .o_active_valid    (active_valid),
      .o_active_qid      (active_qid),
      .i_may_pop         (may_pop),
      .i_abort           (abort),
      .o_close_valid     (turn_close),
      .i_abandon_valid   (abandon_pick_valid && init_done),
      .i_abandon_qid     (abandon_pick_qid),
      .o_abandon_take    (abandon_take),
      .o_abandon_take_qid(abandon_take_qid),
      .o_pick_take       (abandon_pick_take),
      .o_op_valid        (turn_op_valid),
      .i_op_ready        (turn_op_ready),
      .o_op_kind         (turn_op_kind),
      .o_op_store        (turn_op_store),
      .i_load_valid      (load_valid),
      .i_load_entry      (load_entry),
      .o_sp_req_valid    (o_sp_req_valid),
      .i_sp_req_ready    (i_sp_req_ready),
      .o_sp_req          (o_sp_req),
      .o_sp_stop         (o_sp_stop),
      .i_sp_ack_valid    (i_sp_ack_valid),
      .i_sp_ack          (i_sp_ack),
      .i_sp_resp_valid   (i_sp_resp_valid),
      .i_sp_resp         (i_sp_resp),
      .o_spr_valid       (o_spr_valid),
      .i_spr_ready       (i_spr_ready),
      .o_spr_cell        (o_spr_cell),
      .i_spd_valid       (i_spd_valid),
      .i_spd_data        (i_spd_data),
      .i_spd_meta        (i_spd_meta),
      .o_alloc_want      (turn_alloc_want),
      .i_alloc_busy      (alloc_busy),
      .i_alloc_done      (turn_alloc_done),
      .i_alloc_ok        (i_alloc_ok),
      .i_alloc_blk       (i_alloc_blk),
      .o_stage_we        (stage_we),
      .o_stage_addr      (stage_addr),
      .o_stage_data      (stage_data),
      .i_buffer_free     (buffer_free),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .o_free_valid      (turn_free_valid),
      .i_free_ready      (turn_free_ready),
      .o_free_ring       (turn_free_ring),
      .o_free_ring_n     (turn_free_ring_n),
      .o_lost_blocks     (o_lost_blocks),
      .o_abandoned       (abandoned),
      .o_abandoned_pkts  (abandoned_pkts),
      .o_rel_valid       (o_rel_valid),
      .i_rel_ready       (i_rel_ready),
      .o_rel             (o_rel),
      .i_done_valid      (i_blk_done_valid),
      .i_done_qid        (i_blk_done_qid)
  );

  assign o_abandon_valid = abandoned;
  assign o_abandon_qid = active_qid;
  assign o_dram_lost = abandoned;
  assign o_abandon_pkts = abandoned_pkts;

  // block writes
  sht_spill_write u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dram_base    (i_glb_cfg.dram_base),
      .i_stage_we     (stage_we),
      .i_stage_addr   (stage_addr),
      .i_stage_data   (stage_data),
      .o_buffer_free  (buffer_free),
      .i_job_valid    (job_valid),
      .o_job_ready    (job_ready),
      .i_job          (job),
      .i_job_stale    (abort),
      .i_mark_valid   (mark_valid),
      .i_mark_qid     (mark_qid),
      .o_written_valid(written_valid),
      .i_written_ready(written_ready),
      .o_written_qid  (written_qid),
      .o_err_valid    (err_valid),
      .o_err_qid      (err_qid),
      .o_bresp_err    (o_bresp_err),
      .o_aw_valid     (o_aw_valid),
      .i_aw_ready     (i_aw_ready),
      .o_aw_id        (o_aw_id),
      .o_aw_addr      (o_aw_addr),
      .o_w_valid      (o_w_valid),
      .i_w_ready      (i_w_ready),
      .o_w_data       (o_w_data),
      .o_w_last       (o_w_last),
      .i_b_valid      (i_b_valid),
      .i_b_id         (i_b_id),
      .i_b_resp       (i_b_resp)
  );

  assign o_blk_written_valid = written_valid && written_ready;
  assign o_blk_written_qid   = written_qid;

  // Refill withdraws the reads of a failed write's queue at once, because the abandon
  // itself may wait for a turn in progress.
  logic wr_err_valid_r;
  qid_t wr_err_qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_err_valid_r <= 1'b0;
    end else begin
      wr_err_valid_r <= err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_err_qid_r <= err_qid;
  end

  assign o_wr_err_valid = wr_err_valid_r;
  assign o_wr_err_qid   = wr_err_qid_r;

`ifndef SYNTHESIS
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_mig_cmd_valid && !i_mig_cmd_ready) |=> o_mig_cmd_valid && $stable(
      o_mig_cmd
  ));
  a_no_splice_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mig_cmd_valid && i_mig_cmd_ready && (o_mig_cmd.kind == MCMD_SPLICE)
      && o_sp_req_valid && i_sp_req_ready) |-> (o_mig_cmd.qid != o_sp_req.qid))
  else $error("sht_spill: splice and pop of one queue in one cycle");
  // the bound a turn keeps on T never exceeds the count in the state ram
  a_cont_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_state.s1_valid_r && (u_state.s1_kind_r == OP_STORE) && (u_state.s1_qid_r == active_qid)
      && active_valid) |-> (u_state.wdata.t_cells >= u_turn.t_low_r))
  else $error("sht_spill: a turn's lower bound of T exceeds T");
`endif

endmodule
