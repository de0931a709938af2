module sht_qm
  import sht_pkg::*;
  import sht_qm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // enqueue from ingress
    input  logic    i_enq_valid,
    output logic    o_enq_ready,
    input  qm_enq_t i_enq,

    // launch from the scheduler
    input logic  i_launch_valid,
    input qid_t  i_launch_qid,
    input port_t i_launch_port,

    // popped descriptor and its release
    output logic     o_launch_valid,
    output launch_t  o_launch,
    output logic     o_rel_valid,
    output adm_rel_t o_rel,

    // scheduler events
    output logic    o_evt_enq_valid,
    output qm_evt_t o_evt_enq,
    output logic    o_evt_deq_valid,
    output qm_evt_t o_evt_deq,

    // status reads
    input  logic                        i_stat_rd_valid,
    input  qid_t                        i_stat_rd_qid,
    output logic                        o_stat_rd_valid,
    output logic       [CELL_CNT_W-1:0] o_stat_rd_pkts,
    output mig_state_e                  o_stat_rd_state,

    output logic [DESC_W:0] o_desc_free,
    output logic            o_init_done
);

  // table clear after reset
  logic init_busy_r;
  logic init_done_r;
  qid_t init_qid_r;

  logic stat_rd_r;
  qid_t stat_qid_r;
  logic enq_ready;
  logic enq_fire;
  logic same_queue_r;

  logic alloc_valid;
  desc_id_t alloc_id;

  logic enq_x_valid;
  qid_t enq_x_qid;
  pkt_bytes_t enq_x_bytes;
  logic enq_wr_valid;
  qid_t enq_wr_qid;
  pkt_cnt_t enq_wr_h_enq;
  logic enq_wr_first;
  logic enq_wr_second;
  desc_ref_t enq_wr_ref;
  logic link_we;
  desc_id_t link_addr;
  desc_ref_t link_data;
  logic desc_we;
  desc_id_t desc_addr;
  desc_t desc_data;

  logic deq_x_valid;
  qid_t deq_x_qid;
  logic deq_wr_valid;
  qid_t deq_wr_qid;
  deq_count_t deq_wr_count;
  logic free_valid;
  desc_id_t free_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_qid_r <= '0;
      stat_rd_r <= 1'b0;
      same_queue_r <= 1'b0;
    end else begin
      if (init_busy_r) begin
        init_qid_r <= init_qid_r + QID_W'(1);
        if (init_qid_r == QID_W'(NUM_QUEUES - 1)) begin
          init_busy_r <= 1'b0;
          init_done_r <= 1'b1;
        end
      end
      stat_rd_r <= i_stat_rd_valid;
      same_queue_r <= enq_fire && i_launch_valid && (i_enq.qid == i_launch_qid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stat_rd_valid) begin
      stat_qid_r <= i_stat_rd_qid;
    end
  end

  // the status read borrows the enqueue read ports for one cycle
  assign enq_ready = init_done_r && !stat_rd_r && alloc_valid;
  assign o_enq_ready = i_rst_n && enq_ready;
  assign enq_fire = i_enq_valid && o_enq_ready;

  sht_qm_desc_free u_desc_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_id   (alloc_id),
      .i_alloc      (enq_fire),
      .i_free       (free_valid),
      .i_free_id    (free_id),
      .o_free_count (o_desc_free)
  );

  sht_qm_enq u_enq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_busy   (init_busy_r),
      .i_init_qid    (init_qid_r),
      .i_enq_fire    (enq_fire),
      .i_enq_op      (ENQ_INGRESS),
      .i_enq         (i_enq),
      .i_enq_id      (alloc_id),
      .i_stat_rd     (stat_rd_r),
      .i_stat_qid    (stat_qid_r),
      .o_stat_valid  (o_stat_rd_valid),
      .o_stat_pkts   (o_stat_rd_pkts),
      .o_stat_state  (o_stat_rd_state),
      .i_same_queue  (same_queue_r),
      .i_deq_x_valid (deq_x_valid),
      .i_deq_x_qid   (deq_x_qid),
      .i_deq_wr_valid(deq_wr_valid),
      .i_deq_wr_qid  (deq_wr_qid),
      .i_deq_wr_count(deq_wr_count),
      .o_x_valid     (enq_x_valid),
      .o_x_qid       (enq_x_qid),
      .o_x_bytes     (enq_x_bytes),
      .o_wr_valid    (enq_wr_valid),
      .o_wr_qid      (enq_wr_qid),
      .o_wr_h_enq    (enq_wr_h_enq),
      .o_wr_first    (enq_wr_first),
      .o_wr_second   (enq_wr_second),
      .o_wr_ref      (enq_wr_ref),
      .o_link_we     (link_we),
      .o_link_addr   (link_addr),
      .o_link_data   (link_data),
      .o_desc_we     (desc_we),
      .o_desc_addr   (desc_addr),
      .o_desc_data   (desc_data),
      .o_evt_valid   (o_evt_enq_valid),
      .o_evt         (o_evt_enq)
  );

  sht_qm_deq u_deq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_busy    (init_busy_r),
      .i_init_qid     (init_qid_r),
      .i_launch_valid (i_launch_valid),
      .i_launch_op    (DEQ_LAUNCH),
      .i_launch_qid   (i_launch_qid),
      .i_launch_port  (i_launch_port),
      .i_same_queue   (same_queue_r),
      .i_enq_x_bytes  (enq_x_bytes),
      .i_enq_x_valid  (enq_x_valid),
      .i_enq_x_qid    (enq_x_qid),
      .i_enq_wr_valid (enq_wr_valid),
      .i_enq_wr_qid   (enq_wr_qid),
      .i_enq_wr_h_enq (enq_wr_h_enq),
      .i_enq_wr_first (enq_wr_first),
      .i_enq_wr_second(enq_wr_second),
      .i_enq_wr_ref   (enq_wr_ref),
      .i_link_we      (link_we),
      .i_link_addr    (link_addr),
      .i_link_data    (link_data),
      .i_desc_we      (desc_we),
      .i_desc_addr    (desc_addr),
      .i_desc_data    (desc_data),
      .o_x_valid      (deq_x_valid),
      .o_x_qid        (deq_x_qid),
      .o_wr_valid     (deq_wr_valid),
      .o_wr_qid       (deq_wr_qid),
      .o_wr_count     (deq_wr_count),
      .o_free_valid   (free_valid),
      .o_free_id      (free_id),
      .o_evt_valid    (o_evt_deq_valid),
      .o_evt          (o_evt_deq),
      .o_launch_valid (o_launch_valid),
      .o_launch       (o_launch),
      .o_rel_valid    (o_rel_valid),
      .o_rel          (o_rel)
  );

  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  a_enq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_enq_valid && !o_enq_ready) |=> (i_enq_valid && $stable(
      i_enq
  )))
  else $error("sht_qm: enqueue dropped or changed while waiting");
  a_no_launch_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch_valid |-> init_done_r)
  else $error("sht_qm: launch before the tables are cleared");
  a_one_stat_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_rd_valid |-> !stat_rd_r);
  a_launch_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> ##QM_LAUNCH_LAT (o_launch_valid && o_rel_valid));
  a_deq_event_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> ##QM_EVT_LAT o_evt_deq_valid);
  a_one_event_per_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_evt_enq_valid && o_evt_deq_valid) |-> (o_evt_enq.qid != o_evt_deq.qid));
  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);
`endif

endmodule
