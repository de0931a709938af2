module sht_qm_deq
  import sht_pkg::*;
  import sht_qm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // table clear
    input logic i_init_busy,
    input qid_t i_init_qid,

    // launch from the scheduler
    input logic    i_launch_valid,
    input deq_op_e i_launch_op,
    input qid_t    i_launch_qid,
    input port_t   i_launch_port,

    // enqueue of the same queue in the state stage
    input logic       i_same_queue,
    input pkt_bytes_t i_enq_x_bytes,

    // enqueue side
    input logic      i_enq_x_valid,
    input qid_t      i_enq_x_qid,
    input logic      i_enq_wr_valid,
    input qid_t      i_enq_wr_qid,
    input pkt_cnt_t  i_enq_wr_h_enq,
    input logic      i_enq_wr_first,
    input logic      i_enq_wr_second,
    input desc_ref_t i_enq_wr_ref,
    input logic      i_link_we,
    input desc_id_t  i_link_addr,
    input desc_ref_t i_link_data,
    input logic      i_desc_we,
    input desc_id_t  i_desc_addr,
    input desc_t     i_desc_data,

    // operation in the state stage and its write
    output logic       o_x_valid,
    output qid_t       o_x_qid,
    output logic       o_wr_valid,
    output qid_t       o_wr_qid,
    output deq_count_t o_wr_count,

    output logic     o_free_valid,
    output desc_id_t o_free_id,

    output logic    o_evt_valid,
    output qm_evt_t o_evt,

    output logic     o_launch_valid,
    output launch_t  o_launch,
    output logic     o_rel_valid,
    output adm_rel_t o_rel
);

  localparam int unsigned DEQ_W = $bits(deq_state_t);
  localparam int unsigned REF_W = $bits(desc_ref_t);

  // state stage
  logic x_valid_r;
  qid_t x_qid_r;
  port_t x_port_r;
  // spill pop has no path yet, so only the assertions read the opcode
  /* verilator lint_off UNUSEDSIGNAL */
  deq_op_e x_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic x_hit_wr_r;
  logic x_hit_last_r;
  logic x_hit_next_r;
  desc_ref_t next_bypass_r;

  // enqueue write of the previous cycle
  pkt_cnt_t last_h_enq_r;
  logic last_first_r;
  logic last_second_r;
  desc_ref_t last_ref_r;

  deq_state_t ram_state;
  pkt_cnt_t ram_h_enq;
  desc_ref_t ram_first;
  desc_ref_t ram_second;
  desc_ref_t ram_next;

  pkt_cnt_t cur_h_enq;
  desc_ref_t cur_first;
  desc_ref_t cur_second;
  desc_ref_t cur_next;
  pkt_cnt_t held;
  logic more;
  logic more_two;
  desc_ref_t head;
  desc_ref_t next;
  deq_state_t new_state;
  qm_evt_t new_evt;

  // write stage
  logic wr_valid_r;
  qid_t wr_qid_r;
  port_t wr_port_r;
  deq_state_t wr_state_r;
  desc_id_t wr_head_id_r;
  pkt_size_t wr_head_size_r;
  deq_state_t wr_state;
  logic wr_link_re_r;
  desc_id_t wr_next_id_r;
  qm_evt_t evt_r;

  // link and descriptor return
  logic rd_valid_r;
  qid_t rd_qid_r;
  port_t rd_port_r;
  logic rd_link_r;
  desc_ref_t link_rdata;
  desc_t desc_rdata;

  logic out_valid_r;
  qid_t out_qid_r;
  port_t out_port_r;
  desc_t out_desc_r;

  logic next_we;

  // read stage
  assign next_we = rd_valid_r && rd_link_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
    end else begin
      x_valid_r <= i_launch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    x_qid_r <= i_launch_qid;
    x_port_r <= i_launch_port;
    x_op_r <= i_launch_op;
    x_hit_wr_r <= i_enq_x_valid && (i_enq_x_qid == i_launch_qid);
    x_hit_last_r <= i_enq_wr_valid && (i_enq_wr_qid == i_launch_qid);
    x_hit_next_r <= next_we && (rd_qid_r == i_launch_qid);
    next_bypass_r <= link_rdata;

    last_h_enq_r <= i_enq_wr_h_enq;
    last_first_r <= i_enq_wr_first;
    last_second_r <= i_enq_wr_second;
    last_ref_r <= i_enq_wr_ref;
  end

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DEQ_W)
  ) u_state (
      .i_clk  (i_clk),
      .i_re   (i_launch_valid),
      .i_raddr(i_launch_qid),
      .o_rdata(ram_state),
      .i_we   (i_init_busy || wr_valid_r),
      .i_waddr(i_init_busy ? i_init_qid : wr_qid_r),
      .i_wdata(i_init_busy ? '0 : wr_state)
  );

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(PKT_CNT_W)
  ) u_enq_count (
      .i_clk  (i_clk),
      .i_re   (i_launch_valid),
      .i_raddr(i_launch_qid),
      .o_rdata(ram_h_enq),
      .i_we   (i_init_busy || i_enq_wr_valid),
      .i_waddr(i_init_busy ? i_init_qid : i_enq_wr_qid),
      .i_wdata(i_init_busy ? '0 : i_enq_wr_h_enq)
  );

  // head pushed into an empty queue
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(REF_W)
  ) u_first (
      .i_clk  (i_clk),
      .i_re   (i_launch_valid),
      .i_raddr(i_launch_qid),
      .o_rdata(ram_first),
      .i_we   (i_enq_wr_first),
      .i_waddr(i_enq_wr_qid),
      .i_wdata(i_enq_wr_ref)
  );

  // descriptor pushed behind a lone head
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(REF_W)
  ) u_second (
      .i_clk  (i_clk),
      .i_re   (i_launch_valid),
      .i_raddr(i_launch_qid),
      .o_rdata(ram_second),
      .i_we   (i_enq_wr_second),
      .i_waddr(i_enq_wr_qid),
      .i_wdata(i_enq_wr_ref)
  );

  // prefetched successor of the head
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(REF_W)
  ) u_next (
      .i_clk  (i_clk),
      .i_re   (i_launch_valid),
      .i_raddr(i_launch_qid),
      .o_rdata(ram_next),
      .i_we   (next_we),
      .i_waddr(rd_qid_r),
      .i_wdata(link_rdata)
  );

  // state stage: the enqueue of this cycle is not seen, the two before it are
  always_comb begin
    if (x_hit_wr_r) begin
      cur_h_enq = i_enq_wr_h_enq;
    end else if (x_hit_last_r) begin
      cur_h_enq = last_h_enq_r;
    end else begin
      cur_h_enq = ram_h_enq;
    end

    if (x_hit_wr_r && i_enq_wr_first) begin
      cur_first = i_enq_wr_ref;
    end else if (x_hit_last_r && last_first_r) begin
      cur_first = last_ref_r;
    end else begin
      cur_first = ram_first;
    end

    if (x_hit_wr_r && i_enq_wr_second) begin
      cur_second = i_enq_wr_ref;
    end else if (x_hit_last_r && last_second_r) begin
      cur_second = last_ref_r;
    end else begin
      cur_second = ram_second;
    end

    cur_next = x_hit_next_r ? next_bypass_r : ram_next;

    held = cur_h_enq - ram_state.h_deq;
    more = (held != PKT_CNT_W'(1));
    more_two = more && (held != PKT_CNT_W'(2));
    head = ram_state.h_head_valid ? ram_state.h_head : cur_first;
    next = ram_state.h_next_valid ? cur_next : cur_second;

    new_state = ram_state;
    new_state.h_head = next;
    new_state.h_head_valid = more;
    new_state.h_next_valid = more_two;
    new_state.h_deq = ram_state.h_deq + PKT_CNT_W'(1);

    new_evt.qid = x_qid_r;
    new_evt.h_cells = '0;
    new_evt.backlog = more || i_same_queue;
    if (more) begin
      new_evt.head_bytes = next.size.bytes;
    end else if (i_same_queue) begin
      new_evt.head_bytes = i_enq_x_bytes;
    end else begin
      new_evt.head_bytes = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r  <= 1'b0;
      rd_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      wr_valid_r  <= x_valid_r;
      rd_valid_r  <= wr_valid_r;
      out_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_qid_r <= x_qid_r;
    wr_port_r <= x_port_r;
    wr_state_r <= new_state;
    wr_head_id_r <= head.id;
    wr_head_size_r <= head.size;
    wr_link_re_r <= more_two;
    wr_next_id_r <= next.id;
    evt_r <= new_evt;

    rd_qid_r <= wr_qid_r;
    rd_port_r <= wr_port_r;
    rd_link_r <= wr_link_re_r;

    out_qid_r <= rd_qid_r;
    out_port_r <= rd_port_r;
    out_desc_r <= desc_rdata;
  end

  // write stage: totals, link of the new head and the popped descriptor
  always_comb begin
    wr_state = wr_state_r;
    wr_state.cells_out = wr_state_r.cells_out + CELL_CNT_W'(wr_head_size_r.cells);
    wr_state.bytes_out = wr_state_r.bytes_out + QBYTES_W'(wr_head_size_r.bytes);
  end

  sht_ram_1r1w #(
      .DEPTH(NUM_DESC),
      .WIDTH(REF_W)
  ) u_link (
      .i_clk  (i_clk),
      .i_re   (wr_valid_r && wr_link_re_r),
      .i_raddr(wr_next_id_r),
      .o_rdata(link_rdata),
      .i_we   (i_link_we),
      .i_waddr(i_link_addr),
      .i_wdata(i_link_data)
  );

  sht_ram_1r1w #(
      .DEPTH(NUM_DESC),
      .WIDTH(DESC_DATA_W)
  ) u_desc (
      .i_clk  (i_clk),
      .i_re   (wr_valid_r),
      .i_raddr(wr_head_id_r),
      .o_rdata(desc_rdata),
      .i_we   (i_desc_we),
      .i_waddr(i_desc_addr),
      .i_wdata(i_desc_data)
  );

  assign o_x_valid = x_valid_r;
  assign o_x_qid = x_qid_r;
  assign o_wr_valid = wr_valid_r;
  assign o_wr_qid = wr_qid_r;
  assign o_wr_count.h_deq = wr_state_r.h_deq;
  assign o_wr_count.h_deq_plus_one = wr_state_r.h_deq + PKT_CNT_W'(1);
  assign o_wr_count.h_deq_plus_two = wr_state_r.h_deq + PKT_CNT_W'(2);
  assign o_wr_count.t_deq = wr_state_r.t_deq;

  assign o_free_valid = wr_valid_r;
  assign o_free_id = wr_head_id_r;

  assign o_evt_valid = wr_valid_r;
  assign o_evt = evt_r;

  // launch and its release
  assign o_launch_valid = out_valid_r;
  assign o_launch.qid = out_qid_r;
  assign o_launch.port = out_port_r;
  assign o_launch.desc = out_desc_r;

  assign o_rel_valid = out_valid_r;
  assign o_rel.qid = out_qid_r;
  assign o_rel.iclass = out_desc_r.iclass;
  assign o_rel.pool = out_desc_r.pool;
  assign o_rel.charge = out_desc_r.charge;
  assign o_rel.cells = out_desc_r.cells;
  assign o_rel.lossless = out_desc_r.lossless;
  assign o_rel.class_release = 1'b1;
  assign o_rel.desc = 1'b1;
  assign o_rel.spill = 1'b0;

`ifndef SYNTHESIS
  a_launch_backlogged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r |-> (held != '0))
  else $error("sht_qm_deq: launch of empty queue %0d", x_qid_r);
  a_relaunch_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> !(x_valid_r && (x_qid_r == i_launch_qid)) &&
      !(wr_valid_r && (wr_qid_r == i_launch_qid)))
  else $error("sht_qm_deq: queue %0d launched again within %0d cycles", i_launch_qid, RELAUNCH_GAP);
  a_launch_not_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch_valid |-> !i_init_busy);
  a_deq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r |-> (x_op_r == DEQ_LAUNCH));
  a_next_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && ram_state.h_next_valid) |-> ram_state.h_head_valid);
`endif

endmodule
