module sht_qm
  import sht_pkg::*;
  import sht_qm_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = sht_pkg::NUM_QUEUES,
    parameter int unsigned DESC_COUNT  = sht_pkg::NUM_DESC
) (
    input logic i_clk,
    input logic i_rst_n,

    // enqueue from ingress
    input  logic    i_enq_valid,
    output logic    o_enq_ready,
    input  qm_enq_t i_enq,

    // launch from the scheduler
    input logic                      i_launch_valid,
    input qid_t                      i_launch_qid,
    input port_t                     i_launch_port,
    input logic  [LAUNCH_COPIES-1:0] i_launch_copy_valid,
    input qid_t  [LAUNCH_COPIES-1:0] i_launch_copy_qid,

    // popped descriptor and its release
    output logic     o_launch_valid,
    output launch_t  o_launch,
    output logic     o_rel_valid,
    output adm_rel_t o_rel,
    output logic     o_rel_mcast,
    output cell_id_t o_rel_head,

    // scheduler events
    output logic    o_evt_enq_valid,
    output qm_evt_t o_evt_enq,
    output logic    o_evt_deq_valid,
    output qm_evt_t o_evt_deq,

    // cells of H after an enqueue-side change, for refill
    output logic      o_hcnt_valid,
    output qid_t      o_hcnt_qid,
    output cell_cnt_t o_hcnt_cells,

    // status reads
    input  logic                        i_stat_rd_valid,
    input  qid_t                        i_stat_rd_qid,
    output logic                        o_stat_rd_valid,
    output logic       [CELL_CNT_W-1:0] o_stat_rd_pkts,
    output mig_state_e                  o_stat_rd_state,

    // active lossless modes, checked at every spill pop
    input logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] i_lossless,

    // migration
    input  logic     i_dram_room,
    output logic     o_mig_evt_valid,
    output mig_evt_t o_mig_evt,
    input  logic     i_mig_cmd_valid,
    output logic     o_mig_cmd_ready,
    input  mig_cmd_t i_mig_cmd,
    input  logic     i_sp_req_valid,
    output logic     o_sp_req_ready,
    input  sp_req_t  i_sp_req,
    input  logic     i_sp_stop,
    output logic     o_sp_ack_valid,
    output sp_ack_t  o_sp_ack,
    output logic     o_sp_resp_valid,
    output sp_resp_t o_sp_resp,
    input  logic     i_rfa_valid,
    output logic     o_rfa_ready,
    input  qm_enq_t  i_rfa,

    output logic [DESC_W:0] o_desc_free,
    output logic            o_init_done
);

  // table clear after reset
  logic init_busy_r;
  logic init_done_r;
  qid_t init_qid_r;

  logic stat_rd_r;
  qid_t stat_qid_r;

  // a command and a refill append wait here one cycle, so that no ready
  // depends on a valid while they go ahead of ingress
  logic mig_hold_valid_r;
  mig_cmd_t mig_hold_r;
  logic rfa_hold_valid_r;
  qid_t rfa_hold_qid_r;
  desc_t rfa_hold_desc_r;
  logic mig_take;
  logic rfa_take;
  logic mig_load;
  logic rfa_load;

  // a refill append goes to H whatever admission flagged
  logic rfa_spill_unused;

  logic base_ready;
  logic mig_go;
  logic rfa_go;
  logic enq_open;
  logic enq_go;
  logic sp_open;
  logic sp_go;
  logic sp_blocked;

  logic enq_op_valid;
  enq_op_e enq_op;
  qid_t enq_qid;
  desc_t enq_desc;
  logic deq_op_valid;
  deq_op_e deq_op;
  qid_t deq_qid;
  qid_t [LAUNCH_COPIES-1:0] ram_qid;
  logic same_launch_r;
  logic same_pop_r;
  logic same_queue_r;

  logic alloc_valid;
  desc_id_t alloc_id;

  logic enq_x_valid;
  qid_t enq_x_qid;
  logic enq_x_h_add;
  logic enq_x_splice;
  pkt_bytes_t enq_x_bytes;
  pkt_cells_t enq_x_cells;
  logic enq_wr_valid;
  qid_t enq_wr_qid;
  enq_view_t enq_wr_view;
  logic enq_wr_first;
  logic enq_wr_second;
  logic enq_wr_slot;
  desc_ref_t enq_wr_ref;
  logic link_we;
  desc_id_t link_addr;
  desc_ref_t link_data;
  logic desc_we;
  desc_id_t desc_addr;
  desc_t desc_data;

  logic deq_x_valid;
  logic deq_x_pop;
  logic deq_x_pop_take;
  logic deq_wr_pop;
  qid_t deq_x_qid;
  logic deq_wr_valid;
  qid_t deq_wr_qid;
  deq_view_t deq_wr_view;
  logic free_valid;
  desc_id_t free_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_qid_r <= '0;
      stat_rd_r <= 1'b0;
      mig_hold_valid_r <= 1'b0;
      rfa_hold_valid_r <= 1'b0;
      same_launch_r <= 1'b0;
      same_pop_r <= 1'b0;
      same_queue_r <= 1'b0;
    end else begin
      if (init_busy_r) begin
        init_qid_r <= init_qid_r + QID_W'(1);
        if (init_qid_r == QID_W'(QUEUE_COUNT - 1)) begin
          init_busy_r <= 1'b0;
          init_done_r <= 1'b1;
        end
      end
      stat_rd_r <= i_stat_rd_valid;
      if (mig_take) begin
        mig_hold_valid_r <= 1'b1;
      end else if (mig_go) begin
        mig_hold_valid_r <= 1'b0;
      end
      if (rfa_take) begin
        rfa_hold_valid_r <= 1'b1;
      end else if (rfa_go) begin
        rfa_hold_valid_r <= 1'b0;
      end
      same_launch_r <= enq_op_valid && i_launch_valid && (enq_qid == i_launch_qid);
      same_pop_r <= enq_op_valid && sp_go && (enq_qid == i_sp_req.qid);
      same_queue_r <= enq_op_valid && deq_op_valid && (enq_qid == deq_qid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stat_rd_valid) begin
      stat_qid_r <= i_stat_rd_qid;
    end
    if (mig_load) begin
      mig_hold_r <= i_mig_cmd;
    end
    if (rfa_load) begin
      rfa_hold_qid_r  <= i_rfa.qid;
      rfa_hold_desc_r <= i_rfa.desc;
    end
  end

  // enqueue side: command, then refill append, then ingress; the status read
  // borrows the enqueue read ports for one cycle
  assign base_ready = init_done_r && !stat_rd_r;
  assign mig_go = mig_hold_valid_r && base_ready;
  assign rfa_go = rfa_hold_valid_r && !mig_hold_valid_r && base_ready && alloc_valid;
  assign enq_open = base_ready && alloc_valid && !mig_hold_valid_r && !rfa_hold_valid_r;
  assign o_enq_ready = i_rst_n && enq_open;
  assign o_mig_cmd_ready = i_rst_n && init_done_r && (!mig_hold_valid_r || mig_go);
  assign o_rfa_ready = i_rst_n && init_done_r && (!rfa_hold_valid_r || rfa_go);
  assign mig_take = i_mig_cmd_valid && o_mig_cmd_ready;
  assign rfa_take = i_rfa_valid && o_rfa_ready;
  assign rfa_spill_unused = i_rfa.spill;

  // An enqueue goes ahead on the ready without its reset term, which keeps the buffered reset
  // off the allocation and RAM enable cones. The port's ready stays low in reset. A go in a
  // reset cycle reaches only registers that the reset clears, RAM reads, and entries of the
  // free ring, which are written again before they are read.
  assign enq_go = i_enq_valid && enq_open;

  // The holding registers load without the reset and init terms of the readies, which keeps
  // the reset net off their wide enables. They are read only while their valid is set.
  assign mig_load = i_mig_cmd_valid && (!mig_hold_valid_r || mig_go);
  assign rfa_load = i_rfa_valid && (!rfa_hold_valid_r || rfa_go);

  always_comb begin
    enq_op_valid = mig_go || rfa_go || enq_go;
    if (mig_go) begin
      case (mig_hold_r.kind)
        MCMD_CLOSE:  enq_op = ENQ_CLOSE;
        MCMD_SPLICE: enq_op = ENQ_SPLICE;
        default:     enq_op = ENQ_ABANDON;
      endcase
      enq_qid = mig_hold_r.qid;
    end else if (rfa_go) begin
      enq_op  = ENQ_REFILL;
      enq_qid = rfa_hold_qid_r;
    end else begin
      enq_op  = ENQ_INGRESS;
      enq_qid = i_enq.qid;
    end
    enq_desc = rfa_go ? rfa_hold_desc_r : i_enq.desc;
  end

  // dequeue side: a launch is always taken; a spill pop waits for a cycle
  // without one, and keeps clear of the last two pops of its queue and of a
  // splice waiting for its queue
  assign sp_blocked = (deq_x_pop && (deq_x_qid == i_sp_req.qid)) ||
      (deq_wr_pop && (deq_wr_qid == i_sp_req.qid)) ||
      (mig_hold_valid_r && (mig_hold_r.kind != MCMD_CLOSE) && (mig_hold_r.qid == i_sp_req.qid));
  assign sp_open = init_done_r && !i_launch_valid && !sp_blocked;
  assign o_sp_req_ready = i_rst_n && sp_open;

  // a spill pop goes ahead like an enqueue, without the reset term of its ready
  assign sp_go = i_sp_req_valid && sp_open;

  always_comb begin
    deq_op_valid = i_launch_valid || sp_go;
    if (i_launch_valid) begin
      deq_op  = DEQ_LAUNCH;
      deq_qid = i_launch_qid;
    end else begin
      deq_op  = DEQ_SPILL_POP;
      deq_qid = i_sp_req.qid;
    end
  end

  // The RAM read ports take their address from their own copy of the launch register, so that
  // no launch net fans out to every macro of the dequeue side. The read enables come from the
  // operation valid instead of the copies: a copy's valid then only selects the address, and the
  // hold buffers that the layout puts on the enable cone stay off its setup path.
  always_comb begin
    for (int k = 0; k < LAUNCH_COPIES; k++) begin
      ram_qid[k] = i_launch_copy_valid[k] ? i_launch_copy_qid[k] : i_sp_req.qid;
    end
  end

  sht_qm_desc_free #(
      .DESC_COUNT(DESC_COUNT)
  ) u_desc_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_id   (alloc_id),
      .i_alloc      (enq_go || rfa_go),
      .i_free       (free_valid),
      .i_free_id    (free_id),
      .o_free_count (o_desc_free)
  );

  sht_qm_enq #(
      .QUEUE_COUNT(QUEUE_COUNT)
  ) u_enq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_busy    (init_busy_r),
      .i_init_qid     (init_qid_r),
      .i_op_valid     (enq_op_valid),
      .i_op           (enq_op),
      .i_qid          (enq_qid),
      .i_desc         (enq_desc),
      .i_spill        (i_enq.spill),
      .i_room         (i_dram_room),
      .i_id           (alloc_id),
      .i_stat_rd      (stat_rd_r),
      .i_stat_qid     (stat_qid_r),
      .o_stat_valid   (o_stat_rd_valid),
      .o_stat_pkts    (o_stat_rd_pkts),
      .o_stat_state   (o_stat_rd_state),
      .i_same_launch  (same_launch_r),
      .i_same_pop     (same_pop_r && deq_x_pop_take),
      .i_deq_x_valid  (deq_x_valid),
      .i_deq_x_qid    (deq_x_qid),
      .i_deq_wr_valid (deq_wr_valid),
      .i_deq_wr_qid   (deq_wr_qid),
      .i_deq_wr_view  (deq_wr_view),
      .o_x_valid      (enq_x_valid),
      .o_x_qid        (enq_x_qid),
      .o_x_h_add      (enq_x_h_add),
      .o_x_splice     (enq_x_splice),
      .o_x_bytes      (enq_x_bytes),
      .o_x_cells      (enq_x_cells),
      .o_wr_valid     (enq_wr_valid),
      .o_wr_qid       (enq_wr_qid),
      .o_wr_view      (enq_wr_view),
      .o_wr_first     (enq_wr_first),
      .o_wr_second    (enq_wr_second),
      .o_wr_slot      (enq_wr_slot),
      .o_wr_ref       (enq_wr_ref),
      .o_link_we      (link_we),
      .o_link_addr    (link_addr),
      .o_link_data    (link_data),
      .o_desc_we      (desc_we),
      .o_desc_addr    (desc_addr),
      .o_desc_data    (desc_data),
      .o_evt_valid    (o_evt_enq_valid),
      .o_evt          (o_evt_enq),
      .o_hcnt_valid   (o_hcnt_valid),
      .o_hcnt_qid     (o_hcnt_qid),
      .o_hcnt_cells   (o_hcnt_cells),
      .o_mig_evt_valid(o_mig_evt_valid),
      .o_mig_evt      (o_mig_evt)
  );

  sht_qm_deq #(
      .QUEUE_COUNT(QUEUE_COUNT),
      .DESC_COUNT (DESC_COUNT)
  ) u_deq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_busy    (init_busy_r),
      .i_init_qid     (init_qid_r),
      .i_op_valid     (deq_op_valid),
      .i_op           (deq_op),
      .i_qid          (deq_qid),
      .i_port         (i_launch_port),
      .i_room         (i_sp_req.room),
      .i_stop         (i_sp_stop),
      .i_lossless     (i_lossless),
      .i_ram_qid      (ram_qid),
      .i_same_queue   (same_queue_r),
      .i_enq_x_h_add  (enq_x_h_add),
      .i_enq_x_splice (enq_x_splice),
      .i_enq_x_bytes  (enq_x_bytes),
      .i_enq_x_cells  (enq_x_cells),
      .i_enq_x_valid  (enq_x_valid),
      .i_enq_x_qid    (enq_x_qid),
      .i_enq_wr_valid (enq_wr_valid),
      .i_enq_wr_qid   (enq_wr_qid),
      .i_enq_wr_view  (enq_wr_view),
      .i_enq_wr_first (enq_wr_first),
      .i_enq_wr_second(enq_wr_second),
      .i_enq_wr_slot  (enq_wr_slot),
      .i_enq_wr_ref   (enq_wr_ref),
      .i_link_we      (link_we),
      .i_link_addr    (link_addr),
      .i_link_data    (link_data),
      .i_desc_we      (desc_we),
      .i_desc_addr    (desc_addr),
      .i_desc_data    (desc_data),
      .o_x_valid      (deq_x_valid),
      .o_x_pop        (deq_x_pop),
      .o_x_pop_take   (deq_x_pop_take),
      .o_wr_pop       (deq_wr_pop),
      .o_x_qid        (deq_x_qid),
      .o_wr_valid     (deq_wr_valid),
      .o_wr_qid       (deq_wr_qid),
      .o_wr_view      (deq_wr_view),
      .o_free_valid   (free_valid),
      .o_free_id      (free_id),
      .o_evt_valid    (o_evt_deq_valid),
      .o_evt          (o_evt_deq),
      .o_launch_valid (o_launch_valid),
      .o_launch       (o_launch),
      .o_rel_valid    (o_rel_valid),
      .o_rel          (o_rel),
      .o_rel_mcast    (o_rel_mcast),
      .o_rel_head     (o_rel_head),
      .o_sp_ack_valid (o_sp_ack_valid),
      .o_sp_ack       (o_sp_ack),
      .o_sp_resp_valid(o_sp_resp_valid),
      .o_sp_resp      (o_sp_resp)
  );

  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_enq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (i_enq_valid && !o_enq_ready) |=> (i_enq_valid && $stable(
      i_enq
  )))
  else $error("sht_qm: enqueue dropped or changed while waiting");
  a_mig_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (i_mig_cmd_valid && !o_mig_cmd_ready) |=> (i_mig_cmd_valid && $stable(
      i_mig_cmd
  )))
  else $error("sht_qm: migration command dropped or changed while waiting");
  a_rfa_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (i_rfa_valid && !o_rfa_ready) |=> (i_rfa_valid && $stable(
      i_rfa
  )))
  else $error("sht_qm: refill append dropped or changed while waiting");
  a_sp_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (i_sp_req_valid && !o_sp_req_ready) |=> (i_sp_req_valid && $stable(
      i_sp_req
  )))
  else $error("sht_qm: spill request dropped or changed while waiting");
  a_launch_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_copy_valid == {LAUNCH_COPIES{i_launch_valid}}
      && (!i_launch_valid || i_launch_copy_qid == {LAUNCH_COPIES{i_launch_qid}}))
  else $error("sht_qm: launch copies differ from the launch");

  a_no_launch_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch_valid |-> init_done_r)
  else $error("sht_qm: launch before the tables are cleared");
  a_one_stat_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_rd_valid |-> !stat_rd_r);
  a_one_enq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({mig_go, rfa_go, enq_go}));
  a_one_deq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_launch_valid && sp_go));
  a_sp_req_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sp_go |-> !(deq_x_pop && (deq_x_qid == i_sp_req.qid)) &&
      !(deq_wr_pop && (deq_wr_qid == i_sp_req.qid)))
  else $error("sht_qm: spill pop of queue %0d within two cycles of another", i_sp_req.qid);
  a_splice_not_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mig_take && (i_mig_cmd.kind != MCMD_CLOSE) && i_sp_req_valid) |->
      (i_mig_cmd.qid != i_sp_req.qid))
  else $error("sht_qm: splice and spill pop of queue %0d issued together", i_sp_req.qid);
  a_mig_cmd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mig_cmd_valid |-> (i_mig_cmd.kind inside {MCMD_CLOSE, MCMD_SPLICE, MCMD_ABANDON}));
  a_launch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_launch_valid |-> ##QM_LAUNCH_LAT (o_launch_valid && o_rel_valid));
  a_sp_ack_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && sp_go |-> ##2 o_sp_ack_valid);
  a_sp_resp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_sp_ack_valid && o_sp_ack.taken) |-> ##(QM_LAUNCH_LAT - 2) (o_sp_resp_valid
      && !o_launch_valid));
  a_deq_event_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_launch_valid |-> ##QM_EVT_LAT o_evt_deq_valid);
  a_mig_event_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && mig_go |-> ##QM_EVT_LAT o_mig_evt_valid);
  a_one_event_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_evt_enq_valid && o_evt_deq_valid) |-> (o_evt_enq.qid != o_evt_deq.qid));
  a_one_count_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_hcnt_valid && o_evt_deq_valid) |-> (o_hcnt_qid != o_evt_deq.qid));
  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && init_done_r |=> init_done_r);
`endif

endmodule
