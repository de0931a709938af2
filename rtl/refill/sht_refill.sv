module sht_refill
  import sht_pkg::*;
  import sht_refill_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // only the DRAM base is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  glb_cfg_t                       i_glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cell_cnt_t                      i_refill_pool_size,
    input  cell_cnt_t                      i_refill_used,
    // active per-queue configuration
    output logic                           o_qcfg_rd_valid,
    output qid_t                           o_qcfg_rd_qid,
    input  qcfg_t                          i_qcfg,
    // queue manager
    input  logic                           i_hcnt_valid,
    input  qid_t                           i_hcnt_qid,
    input  cell_cnt_t                      i_hcnt_cells,
    input  logic                           i_evt_deq_valid,
    input  qm_evt_t                        i_evt_deq,
    output logic                           o_rfa_valid,
    input  logic                           i_rfa_ready,
    output qm_enq_t                        o_rfa,
    // cell buffer
    output logic                           o_rfw_valid,
    input  logic                           i_rfw_ready,
    output logic       [  CELL_DATA_W-1:0] o_rfw_data,
    output cell_id_t                       o_rfw_mate,
    output logic                           o_rfw_mate_valid,
    input  cell_id_t                       i_rfw_cell,
    output logic                           o_lnk_valid,
    input  logic                           i_lnk_ready,
    output pair_t                          o_lnk_pair,
    output pair_t                          o_lnk_next,
    output logic                           o_rff_valid,
    input  logic                           i_rff_ready,
    output cell_id_t                       o_rff_cell,
    input  logic                           i_rff_next_valid,
    input  pair_t                          i_rff_next,
    // spill engine
    input  logic                           i_seg_start_valid,
    input  seg_start_t                     i_seg_start,
    input  logic                           i_blk_written_valid,
    input  qid_t                           i_blk_written_qid,
    output logic                           o_blk_done_valid,
    output qid_t                           o_blk_done_qid,
    output logic                           o_abandon_req_valid,
    output qid_t                           o_abandon_req_qid,
    input  logic                           i_abandon_valid,
    input  qid_t                           i_abandon_qid,
    input  cell_cnt_t                      i_abandon_pkts,
    output logic       [   NUM_QUEUES-1:0] o_abandon_pend,
    input  logic                           i_wr_err_valid,
    input  qid_t                           i_wr_err_qid,
    // dram block manager
    output logic                           o_free_valid,
    input  logic                           i_free_ready,
    output dram_blk_t                      o_free_blk,
    // dram arbiter
    output logic       [   NUM_QUEUES-1:0] o_rf_work,
    output logic       [   NUM_QUEUES-1:0] o_rf_pend,
    input  logic                           i_rf_grant_valid,
    input  qid_t                           i_rf_grant_qid,
    output logic                           o_rf_result_valid,
    output logic                           o_rf_result_used,
    // read channels
    output logic                           o_ar_valid,
    input  logic                           i_ar_ready,
    output logic       [     AXI_ID_W-1:0] o_ar_id,
    output logic       [   AXI_ADDR_W-1:0] o_ar_addr,
    output logic       [MAX_READ_TAGS-1:0] o_ar_cancel,
    input  logic                           i_ar_drop_valid,
    input  rd_tag_t                        i_ar_drop_id,
    input  logic                           i_r_valid,
    output logic                           o_r_ready,
    input  logic       [     AXI_ID_W-1:0] i_r_id,
    input  logic       [   AXI_DATA_W-1:0] i_r_data,
    input  logic       [              1:0] i_r_resp,
    input  logic                           i_r_last,
    // admission
    output logic                           o_rfe_valid,
    input  logic                           i_rfe_ready,
    output rf_evt_t                        o_rfe,
    input  logic                           i_rsv_resp_valid,
    input  logic                           i_rsv_ok,
    // status and statistics
    output logic                           o_rresp_err,
    output logic       [              7:0] o_lost_blocks,
    output logic                           o_seg_drop_valid,
    output qid_t                           o_seg_drop_qid,
    output cell_cnt_t                      o_seg_drop_pkts
);

  localparam int unsigned NT = MAX_READ_TAGS;
  localparam int unsigned ABANDON_DEPTH = 4;
  localparam int unsigned QUIET_CYCLES = 4;

  typedef enum logic [3:0] {
    A_IDLE,
    A_WAIT,
    A_FLUSH,
    A_STATE,
    A_LAND_PICK,
    A_LAND_RD,
    A_LAND_FREE,
    A_CHAIN_C0,
    A_CHAIN_LINK,
    A_CHAIN_C1,
    A_PEND,
    A_EVT
  } abandon_state_e;

  // tag table
  qid_t tag_qid[NT];
  logic [BURST_W-1:0] tag_burst[NT];
  dram_blk_t tag_blk[NT];
  logic [NT-1:0] tag_flushed;
  logic tag_free;
  rd_tag_t tag_pick;
  logic pick_valid;
  rd_tag_t pick_tag;
  qid_t pick_qid;
  logic [BURST_W-1:0] pick_burst;
  logic walk_any;
  rd_tag_t walk_tag;
  logic [BEAT_W-1:0] walk_beat;
  logic walk_more;

  // unit links
  logic issue_valid;
  issue_t issue;
  logic ar_room;
  logic done_valid;
  logic done_ready;
  done_t done_data;
  logic done_applied;
  // the tag table needs the tag and burst of a committed burst
  /* verilator lint_off UNUSEDSIGNAL */
  done_t done_applied_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsv_valid;
  logic rsv_ready;
  rf_evt_t rsv_evt;
  logic queue_idle;
  logic [INFL_W-1:0] abandon_infl;
  logic [NUM_QUEUES-1:0] open;
  logic pop_done;
  rd_tag_t pop_done_tag;
  logic hdr_ok;
  logic cell_done;
  logic landed;
  rd_tag_t landed_tag;
  logic [BEAT_W-1:0] landed_beat;
  logic retry;
  rd_tag_t retry_tag;
  logic [NT-1:0] retry_pend;
  logic hdr_rd_valid;
  rd_tag_t hdr_rd_tag;
  logic [HDR_W-1:0] hdr_rdata;
  logic commit_landed_rd_valid;
  logic [TAG_W+BEAT_W-1:0] commit_landed_rd_addr;
  logic landed_rd_valid;
  logic [TAG_W+BEAT_W-1:0] landed_rd_addr;
  landed_t landed_rdata;
  logic drop_valid;
  logic drop_ready;
  cell_id_t drop_cell;
  logic commit_idle;
  logic commit_start;
  logic commit_end;
  rd_tag_t commit_end_tag;
  logic commit_out_empty;
  logic commit_rff_valid;
  logic commit_rff_ready;
  cell_id_t commit_rff_cell;
  logic commit_rfe_valid;
  logic commit_rfe_ready;
  typedef enum logic [1:0] {
    RFF_SRC_NONE = 2'd0,
    RFF_SRC_ABANDON = 2'd1,
    RFF_SRC_DROP = 2'd2,
    RFF_SRC_COMMIT = 2'd3
  } rff_source_e;
  rff_source_e rff_source;
  rff_source_e rff_lock_r;
  logic ab_rff_ready;
  typedef enum logic [1:0] {
    RFE_SRC_NONE = 2'd0,
    RFE_SRC_RSV = 2'd1,
    RFE_SRC_ABANDON = 2'd2,
    RFE_SRC_COMMIT = 2'd3
  } rfe_source_e;
  rfe_source_e rfe_source;
  rfe_source_e rfe_lock_r;
  rf_evt_t commit_rfe;
  cstate_t ab_state;

  // abandon
  abandon_state_e astate_r;
  logic ab_empty;
  // room is given by one abandon per segment, so only an assertion reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic ab_full;
  /* verilator lint_on UNUSEDSIGNAL */
  qid_t ab_qid;
  cell_cnt_t ab_popped;
  cell_cnt_t ab_lost_r;
  logic ab_pop;
  logic lock;
  logic [NUM_QUEUES-1:0] ab_pend_r;
  logic [NUM_QUEUES-1:0] withdraw_r;
  logic [NUM_QUEUES-1:0] queue_work;
  logic [NUM_QUEUES-1:0] queue_pend;
  logic issue_cancel;
  logic [2:0] quiet_r;
  logic ab_queue_op;
  logic ab_commit_rd;
  logic [CELL_CNT_W-1:0] ab_big_r;
  // the walk keeps its own copy of the head pair
  /* verilator lint_off UNUSEDSIGNAL */
  cstate_t ab_cs_r;
  /* verilator lint_on UNUSEDSIGNAL */
  pair_t ab_cur_r;
  pair_t ab_link_r;
  logic ab_rff_valid;
  cell_id_t ab_rff_cell;
  logic [2:0] rff_out_r;
  logic rff_fire;
  logic ab_evt_valid;
  rf_evt_t ab_evt;

  sht_refill_queue u_queue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_refill_pool_size (i_refill_pool_size),
      .i_refill_used      (i_refill_used),
      .o_qcfg_rd_valid    (o_qcfg_rd_valid),
      .o_qcfg_rd_qid      (o_qcfg_rd_qid),
      .i_qcfg             (i_qcfg),
      .i_hcnt_valid       (i_hcnt_valid),
      .i_hcnt_qid         (i_hcnt_qid),
      .i_hcnt_cells       (i_hcnt_cells),
      .i_evt_deq_valid    (i_evt_deq_valid),
      .i_evt_deq          (i_evt_deq),
      .i_seg_start_valid  (i_seg_start_valid),
      .i_seg_start        (i_seg_start),
      .i_blk_written_valid(i_blk_written_valid),
      .i_blk_written_qid  (i_blk_written_qid),
      .o_rf_work          (queue_work),
      .o_rf_pend          (queue_pend),
      .i_rf_grant_valid   (i_rf_grant_valid),
      .i_rf_grant_qid     (i_rf_grant_qid),
      .o_rf_result_valid  (o_rf_result_valid),
      .o_rf_result_used   (o_rf_result_used),
      .o_rsv_valid        (rsv_valid),
      .i_rsv_ready        (rsv_ready),
      .o_rsv              (rsv_evt),
      .i_rsv_resp_valid   (i_rsv_resp_valid),
      .i_rsv_ok           (i_rsv_ok),
      .i_tag_free         (tag_free),
      .i_tag_pick         (tag_pick),
      .i_ar_room          (ar_room),
      .o_issue_valid      (issue_valid),
      .o_issue            (issue),
      .i_done_valid       (done_valid),
      .o_done_ready       (done_ready),
      .i_done             (done_data),
      .o_done_applied     (done_applied),
      .o_done_applied_data(done_applied_data),
      .i_open             (open),
      .i_lock             (lock),
      .i_abandon_pend     (ab_pend_r),
      .i_abandon_valid    (ab_queue_op),
      .i_abandon_qid      (ab_qid),
      .i_abandon_end      (ab_pop),
      .o_abandon_ack      (),
      .o_abandon_infl     (abandon_infl),
      .o_idle             (queue_idle),
      .o_inputs_empty     ()
  );

  sht_refill_land u_land (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dram_base        (i_glb_cfg.dram_base),
      .i_issue_valid      (issue_valid),
      .i_issue            (issue),
      .i_tag_burst        (tag_burst),
      .i_tag_blk          (tag_blk),
      .i_tag_qid          (tag_qid),
      .i_tag_flushed      (tag_flushed),
      .i_tag_cancel       (o_ar_cancel),
      .o_ar_valid         (o_ar_valid),
      .i_ar_ready         (i_ar_ready),
      .o_ar_id            (o_ar_id),
      .o_ar_addr          (o_ar_addr),
      .o_ar_room          (ar_room),
      .i_r_valid          (i_r_valid),
      .o_r_ready          (o_r_ready),
      .i_r_id             (i_r_id),
      .i_r_data           (i_r_data),
      .i_r_resp           (i_r_resp),
      .i_r_last           (i_r_last),
      .o_rfw_valid        (o_rfw_valid),
      .i_rfw_ready        (i_rfw_ready),
      .o_rfw_data         (o_rfw_data),
      .o_rfw_mate         (o_rfw_mate),
      .o_rfw_mate_valid   (o_rfw_mate_valid),
      .i_rfw_cell         (i_rfw_cell),
      .o_drop_valid       (drop_valid),
      .i_drop_ready       (drop_ready),
      .o_drop_cell        (drop_cell),
      .o_pop_done         (pop_done),
      .o_pop_done_tag     (pop_done_tag),
      .o_hdr_ok           (hdr_ok),
      .o_cell_done        (cell_done),
      .o_landed           (landed),
      .o_landed_tag       (landed_tag),
      .o_landed_beat      (landed_beat),
      .o_retry            (retry),
      .o_retry_tag        (retry_tag),
      .o_retry_pend       (retry_pend),
      .i_hdr_rd_valid     (hdr_rd_valid),
      .i_hdr_rd_tag       (hdr_rd_tag),
      .o_hdr_rdata        (hdr_rdata),
      .i_landed_rd_valid  (landed_rd_valid),
      .i_landed_rd_addr   (landed_rd_addr),
      .o_landed_rdata     (landed_rdata),
      .o_abandon_req_valid(o_abandon_req_valid),
      .o_abandon_req_qid  (o_abandon_req_qid),
      .o_rresp_err        (o_rresp_err)
  );

  sht_refill_commit u_commit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pick_valid     (pick_valid),
      .i_pick_tag       (pick_tag),
      .i_hold           (lock),
      .o_idle           (commit_idle),
      .o_end            (commit_end),
      .o_end_tag        (commit_end_tag),
      .i_pick_qid       (pick_qid),
      .i_pick_burst     (pick_burst),
      .i_tag_blk        (tag_blk),
      .o_start          (commit_start),
      .o_hdr_rd_valid   (hdr_rd_valid),
      .o_hdr_rd_tag     (hdr_rd_tag),
      .i_hdr_rdata      (hdr_rdata),
      .o_landed_rd_valid(commit_landed_rd_valid),
      .o_landed_rd_addr (commit_landed_rd_addr),
      .i_landed_rdata   (landed_rdata),
      .o_lnk_valid      (o_lnk_valid),
      .i_lnk_ready      (i_lnk_ready),
      .o_lnk_pair       (o_lnk_pair),
      .o_lnk_next       (o_lnk_next),
      .o_lnk_empty      (commit_out_empty),
      .o_rfa_valid      (o_rfa_valid),
      .i_rfa_ready      (i_rfa_ready),
      .o_rfa            (o_rfa),
      .o_rff_valid      (commit_rff_valid),
      .i_rff_ready      (commit_rff_ready),
      .o_rff_cell       (commit_rff_cell),
      .o_rfe_valid      (commit_rfe_valid),
      .i_rfe_ready      (commit_rfe_ready),
      .o_rfe            (commit_rfe),
      .o_done_valid     (done_valid),
      .i_done_ready     (done_ready),
      .o_done           (done_data),
      .o_free_valid     (o_free_valid),
      .i_free_ready     (i_free_ready),
      .o_free_blk       (o_free_blk),
      .o_blk_done_valid (o_blk_done_valid),
      .o_blk_done_qid   (o_blk_done_qid),
      .o_open           (open),
      .i_ab_valid       (ab_commit_rd),
      .i_ab_qid         (ab_qid),
      .o_ab_state       (ab_state)
  );

  sht_refill_tags u_tags (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_issue_valid     (issue_valid),
      .i_issue           (issue),
      .i_issue_cancel    (issue_cancel),
      .i_commit_start    (commit_start),
      .i_commit_start_tag(pick_tag),
      .i_commit_end      (commit_end),
      .i_commit_end_tag  (commit_end_tag),
      .i_done_valid      (done_applied),
      .i_done            (done_applied_data),
      .i_retry           (retry),
      .i_retry_tag       (retry_tag),
      .i_retry_pend      (retry_pend),
      .i_pop_done        (pop_done),
      .i_pop_done_tag    (pop_done_tag),
      .i_hdr_ok          (hdr_ok),
      .i_cell_done       (cell_done),
      .i_landed          (landed),
      .i_landed_tag      (landed_tag),
      .i_landed_beat     (landed_beat),
      .i_cancel          ({i_wr_err_valid, i_abandon_valid, o_abandon_req_valid}),
      .i_cancel_qid      ('{o_abandon_req_qid, i_abandon_qid, i_wr_err_qid}),
      .i_ar_drop         (i_ar_drop_valid),
      .i_ar_drop_tag     (i_ar_drop_id),
      .o_tag_cancel      (o_ar_cancel),
      .i_flush           (astate_r == A_FLUSH),
      .i_flush_qid       (ab_qid),
      .i_walk_load       (astate_r == A_LAND_PICK),
      .i_walk_clear      (astate_r == A_LAND_RD),
      .o_walk_any        (walk_any),
      .o_walk_tag        (walk_tag),
      .o_walk_beat       (walk_beat),
      .o_walk_more       (walk_more),
      .o_tag_qid         (tag_qid),
      .o_tag_burst       (tag_burst),
      .o_tag_blk         (tag_blk),
      .o_tag_flushed     (tag_flushed),
      .o_tag_free        (tag_free),
      .o_tag_pick        (tag_pick),
      .o_pick_valid      (pick_valid),
      .o_pick_tag        (pick_tag),
      .o_pick_qid        (pick_qid),
      .o_pick_burst      (pick_burst)
  );

  // abandon: wait for quiet, flush the tags, free every refill cell of the queue, report
  sht_fifo #(
      .DEPTH(ABANDON_DEPTH),
      .WIDTH(QID_W + CELL_CNT_W)
  ) u_abandon_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_abandon_valid),
      .i_data ({i_abandon_qid, i_abandon_pkts}),
      .o_full (ab_full),
      .i_pop  (ab_pop),
      .o_data ({ab_qid, ab_popped}),
      .o_empty(ab_empty),
      .o_count()
  );

  assign lock = !ab_empty;
  assign o_abandon_pend = ab_pend_r;

  // queues with an abandon queued, whose next segment start must wait for it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ab_pend_r <= '0;
    end else begin
      if (ab_pop) begin
        ab_pend_r[ab_qid] <= 1'b0;
      end
      if (i_abandon_valid) begin
        ab_pend_r[i_abandon_qid] <= 1'b1;
      end
    end
  end
  // Reads of a queue whose segment is being abandoned are withdrawn from the time the abandon
  // is asked for or reported, or a write of the segment fails, until it ends, including
  // bursts of a grant that was already under way when it arrived.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      withdraw_r <= '0;
    end else begin
      if (ab_pop) begin
        withdraw_r[ab_qid] <= 1'b0;
      end
      if (o_abandon_req_valid) begin
        withdraw_r[o_abandon_req_qid] <= 1'b1;
      end
      if (i_abandon_valid) begin
        withdraw_r[i_abandon_qid] <= 1'b1;
      end
      if (i_wr_err_valid) begin
        withdraw_r[i_wr_err_qid] <= 1'b1;
      end
    end
  end

  // A withdrawn queue asks for no grant, because each burst it issued would hold its tag and
  // cells until the abandon ends.
  assign o_rf_work = queue_work & ~withdraw_r;
  assign o_rf_pend = queue_pend & ~withdraw_r;

  assign issue_cancel = withdraw_r[issue.qid]
      || (i_abandon_valid && (i_abandon_qid == issue.qid))
      || (o_abandon_req_valid && (o_abandon_req_qid == issue.qid))
      || (i_wr_err_valid && (i_wr_err_qid == issue.qid));

  assign ab_queue_op = (astate_r == A_FLUSH);
  assign ab_commit_rd = (astate_r == A_FLUSH);
  assign ab_pop = (astate_r == A_EVT) && (rfe_source == RFE_SRC_ABANDON) && i_rfe_ready;
  assign landed_rd_valid = (astate_r == A_LAND_RD) || commit_landed_rd_valid;
  assign landed_rd_addr = (astate_r == A_LAND_RD) ? {walk_tag, walk_beat} : commit_landed_rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      astate_r <= A_IDLE;
      quiet_r  <= '0;
    end else begin
      case (astate_r)
        A_IDLE: begin
          quiet_r <= '0;
          if (!ab_empty) begin
            astate_r <= A_WAIT;
          end
        end
        A_WAIT: begin
          if (queue_idle && commit_idle && commit_out_empty && !drop_valid && (rff_out_r == '0)) begin
            quiet_r <= quiet_r + 1'b1;
            if (quiet_r == 3'(QUIET_CYCLES)) begin
              astate_r <= A_FLUSH;
            end
          end else begin
            quiet_r <= '0;
          end
        end
        A_FLUSH:   astate_r <= A_STATE;
        A_STATE:   astate_r <= A_LAND_PICK;
        A_LAND_PICK: begin
          if (walk_any) begin
            astate_r <= A_LAND_RD;
          end else if (ab_cs_r.open && ab_cs_r.prev_valid) begin
            astate_r <= A_CHAIN_C0;
          end else begin
            astate_r <= A_PEND;
          end
        end
        A_LAND_RD: astate_r <= A_LAND_FREE;
        A_LAND_FREE: begin
          if (ab_rff_ready) begin
            astate_r <= walk_more ? A_LAND_RD : A_LAND_PICK;
          end
        end
        A_CHAIN_C0: begin
          if (ab_rff_ready) begin
            astate_r <= (ab_cur_r == ab_cs_r.prev) ? A_CHAIN_C1 : A_CHAIN_LINK;
          end
        end
        A_CHAIN_LINK: begin
          if (rff_out_r == '0) begin
            astate_r <= A_CHAIN_C1;
          end
        end
        A_CHAIN_C1: begin
          if (!ab_cur_r.two || ab_rff_ready) begin
            astate_r <= (ab_cur_r == ab_cs_r.prev) ? A_PEND : A_CHAIN_C0;
          end
        end
        A_PEND: begin
          if (!(ab_cs_r.open && ab_cs_r.pend_valid) || ab_rff_ready) begin
            astate_r <= A_EVT;
          end
        end
        A_EVT: begin
          if (ab_pop) begin
            astate_r <= A_IDLE;
          end
        end
        default:   astate_r <= A_IDLE;
      endcase
    end
  end

  // the link of a freed pair head comes back once the frees before it have
  always_ff @(posedge i_clk) begin
    if (astate_r == A_STATE) begin
      ab_cs_r  <= ab_state;
      ab_cur_r <= ab_state.head;
      ab_big_r <= CELL_CNT_W'(abandon_infl) + (ab_state.open ? CELL_CNT_W'(ab_state.cells) : '0);
    end
    if (astate_r == A_LAND_PICK) begin
      ab_lost_r <= ab_popped - ab_cs_r.appended;
    end
    if (astate_r == A_CHAIN_C1 && (!ab_cur_r.two || ab_rff_ready) && ab_cur_r != ab_cs_r.prev) begin
      ab_cur_r <= ab_link_r;
    end
  end

  // only the chain free is out while the walk waits for its link
  always_ff @(posedge i_clk) begin
    if (astate_r == A_CHAIN_LINK && i_rff_next_valid) begin
      ab_link_r <= i_rff_next;
    end
  end

  always_comb begin
    ab_rff_valid = 1'b0;
    ab_rff_cell  = ab_cur_r.c0;
    case (astate_r)
      A_LAND_FREE: begin
        ab_rff_valid = 1'b1;
        ab_rff_cell  = landed_rdata.id;
      end
      A_CHAIN_C0: begin
        ab_rff_valid = (rff_out_r == '0);
        ab_rff_cell  = ab_cur_r.c0;
      end
      A_CHAIN_C1: begin
        ab_rff_valid = ab_cur_r.two;
        ab_rff_cell  = ab_cur_r.c1;
      end
      A_PEND: begin
        ab_rff_valid = ab_cs_r.open && ab_cs_r.pend_valid;
        ab_rff_cell  = ab_cs_r.pend;
      end
      default: begin
      end
    endcase
  end

  // frees: abandon first, then flushed landings, then cells past COUNT
  // A free shown and not taken keeps the port until it is taken, because a landing of a
  // withdrawn read can be flushed while the abandon walk runs and the walk would otherwise
  // take the port from it.
  always_comb begin
    rff_source = RFF_SRC_NONE;
    if (rff_lock_r != RFF_SRC_NONE) begin
      rff_source = rff_lock_r;
    end else if (ab_rff_valid) begin
      rff_source = RFF_SRC_ABANDON;
    end else if (astate_r == A_CHAIN_LINK || astate_r == A_CHAIN_C0) begin
      rff_source = RFF_SRC_NONE;
    end else if (drop_valid) begin
      rff_source = RFF_SRC_DROP;
    end else if (commit_rff_valid) begin
      rff_source = RFF_SRC_COMMIT;
    end
  end

  always_comb begin
    o_rff_valid = 1'b0;
    o_rff_cell = ab_rff_cell;
    drop_ready = 1'b0;
    commit_rff_ready = 1'b0;
    ab_rff_ready = 1'b0;
    case (rff_source)
      RFF_SRC_ABANDON: begin
        o_rff_valid  = 1'b1;
        ab_rff_ready = i_rff_ready;
      end
      RFF_SRC_DROP: begin
        o_rff_valid = 1'b1;
        o_rff_cell  = drop_cell;
        drop_ready  = i_rff_ready;
      end
      RFF_SRC_COMMIT: begin
        o_rff_valid = 1'b1;
        o_rff_cell = commit_rff_cell;
        commit_rff_ready = i_rff_ready;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rff_lock_r <= RFF_SRC_NONE;
    end else begin
      rff_lock_r <= (o_rff_valid && !i_rff_ready) ? rff_source : RFF_SRC_NONE;
    end
  end

  assign rff_fire = o_rff_valid && i_rff_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rff_out_r <= '0;
    end else begin
      rff_out_r <= rff_out_r + 3'(rff_fire) - 3'(i_rff_next_valid);
    end
  end

  // admission events: the reservation goes first, it is answered the next cycle
  assign ab_evt_valid = (astate_r == A_EVT);
  assign ab_evt = '{
          kind: RFE_ABANDON,
          qid: ab_qid,
          iclass: '0,
          cells: '0,
          landed: '0,
          pkts: '0,
          loan: 1'b0,
          big: ab_big_r
      };

  // an event shown to admission and not taken stays on the port until it is taken
  always_comb begin
    rfe_source = RFE_SRC_NONE;
    if (rfe_lock_r != RFE_SRC_NONE) begin
      rfe_source = rfe_lock_r;
    end else if (rsv_valid) begin
      rfe_source = RFE_SRC_RSV;
    end else if (ab_evt_valid) begin
      rfe_source = RFE_SRC_ABANDON;
    end else if (commit_rfe_valid) begin
      rfe_source = RFE_SRC_COMMIT;
    end
  end

  always_comb begin
    rsv_ready = 1'b0;
    commit_rfe_ready = 1'b0;
    o_rfe_valid = 1'b0;
    o_rfe = commit_rfe;
    case (rfe_source)
      RFE_SRC_RSV: begin
        o_rfe_valid = 1'b1;
        o_rfe = rsv_evt;
        rsv_ready = i_rfe_ready;
      end
      RFE_SRC_ABANDON: begin
        o_rfe_valid = 1'b1;
        o_rfe = ab_evt;
      end
      RFE_SRC_COMMIT: begin
        o_rfe_valid = 1'b1;
        commit_rfe_ready = i_rfe_ready;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfe_lock_r <= RFE_SRC_NONE;
    end else begin
      rfe_lock_r <= (o_rfe_valid && !i_rfe_ready) ? rfe_source : RFE_SRC_NONE;
    end
  end

  // blocks of an abandoned segment are counted by the spill engine
  assign o_lost_blocks = '0;

  // Packets lost with the segment are counted once the abandon is reported, so appends
  // that committed after the spill engine took its pop count are not counted as lost.
  assign o_seg_drop_valid = ab_pop;
  assign o_seg_drop_qid = ab_qid;
  assign o_seg_drop_pkts = ab_lost_r;

`ifndef SYNTHESIS
  a_abandon_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abandon_valid |-> !ab_full)
  else $error("sht_refill: abandon lost");
  // one abandon per segment, and nothing of a queue while its abandon is queued
  a_abandon_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abandon_valid |-> !ab_pend_r[i_abandon_qid])
  else $error("sht_refill: second abandon of queue %0d", i_abandon_qid);
  a_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abandon_req_valid |-> !ab_pend_r[o_abandon_req_qid])
  else
    $error("sht_refill: abandon request for queue %0d, whose abandon is queued", o_abandon_req_qid);
  a_start_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_start_valid && i_abandon_valid |-> i_seg_start.qid != i_abandon_qid)
  else $error("sht_refill: start and abandon of queue %0d together", i_abandon_qid);
  a_written_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_written_valid |-> !ab_pend_r[i_blk_written_qid])
  else $error("sht_refill: block of queue %0d written during its abandon", i_blk_written_qid);
  a_wr_err_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_err_valid |-> !ab_pend_r[i_wr_err_qid])
  else $error("sht_refill: failed write of queue %0d during its abandon", i_wr_err_qid);
  a_rff_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rff_next_valid |-> rff_out_r != '0);
  a_rff_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_rff_valid && !i_rff_ready) |=> o_rff_valid && $stable(
      o_rff_cell
  ))
  else $error("sht_refill: free dropped or changed while waiting");
  a_withdrawn_read_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid && withdraw_r[tag_qid[rd_tag_t'(o_ar_id)]] |-> o_ar_cancel[rd_tag_t'(o_ar_id)])
  else
    $error(
        "sht_refill: read of withdrawn queue %0d handed out uncancelled",
        tag_qid[rd_tag_t'(o_ar_id)]
    );
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_rfe_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_rfe_valid && !i_rfe_ready) |=> o_rfe_valid && $stable(
      o_rfe
  ));
`endif

endmodule
