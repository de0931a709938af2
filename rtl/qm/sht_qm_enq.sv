module sht_qm_enq
  import sht_pkg::*;
  import sht_qm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // table clear
    input logic i_init_busy,
    input qid_t i_init_qid,

    // accepted enqueue and its descriptor
    input logic     i_enq_fire,
    input enq_op_e  i_enq_op,
    input qm_enq_t  i_enq,
    input desc_id_t i_enq_id,

    // status read, owns the read ports in its cycle
    input  logic       i_stat_rd,
    input  qid_t       i_stat_qid,
    output logic       o_stat_valid,
    output pkt_cnt_t   o_stat_pkts,
    output mig_state_e o_stat_state,

    // dequeue side
    input logic       i_same_queue,
    input logic       i_deq_x_valid,
    input qid_t       i_deq_x_qid,
    input logic       i_deq_wr_valid,
    input qid_t       i_deq_wr_qid,
    input deq_count_t i_deq_wr_count,

    // operation in the state stage
    output logic       o_x_valid,
    output qid_t       o_x_qid,
    output pkt_bytes_t o_x_bytes,

    // state written one cycle after the state stage
    output logic      o_wr_valid,
    output qid_t      o_wr_qid,
    output pkt_cnt_t  o_wr_h_enq,
    output logic      o_wr_first,
    output logic      o_wr_second,
    output desc_ref_t o_wr_ref,
    output logic      o_link_we,
    output desc_id_t  o_link_addr,
    output desc_ref_t o_link_data,
    output logic      o_desc_we,
    output desc_id_t  o_desc_addr,
    output desc_t     o_desc_data,

    output logic    o_evt_valid,
    output qm_evt_t o_evt
);

  localparam int unsigned ENQ_W = $bits(enq_state_t);
  localparam int unsigned DCNT_W = $bits(deq_count_t);

  // read stage
  qid_t rd_qid;
  logic hit_wr_nxt;
  logic hit_last_nxt;
  logic hit_deq_wr_nxt;
  logic hit_deq_last_nxt;

  // state stage
  logic x_valid_r;
  logic x_stat_r;
  qid_t x_qid_r;
  desc_t x_desc_r;
  desc_id_t x_id_r;
  // refill append and splice have no path yet, so only the assertions read the opcode
  /* verilator lint_off UNUSEDSIGNAL */
  enq_op_e x_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic x_hit_wr_r;
  logic x_hit_last_r;
  logic x_hit_deq_wr_r;
  logic x_hit_deq_last_r;

  enq_state_t ram_state;
  deq_count_t ram_count;
  enq_state_t cur_state;
  pkt_cnt_t cur_h_deq;
  pkt_cnt_t cur_h_deq_plus_one;
  pkt_cnt_t cur_h_deq_plus_two;
  logic was_empty;
  logic was_one;
  enq_state_t new_state;
  desc_ref_t new_ref;

  // write stage
  logic wr_valid_r;
  qid_t wr_qid_r;
  enq_state_t wr_state_r;
  enq_state_t wr_state;
  logic wr_first_r;
  logic wr_second_r;
  desc_ref_t wr_ref_r;
  logic wr_link_r;
  desc_id_t wr_link_addr_r;
  desc_t wr_desc_r;
  logic evt_valid_r;
  qm_evt_t evt_r;

  // last write, kept for the bypass
  enq_state_t last_state_r;
  pkt_cnt_t deq_last_h_deq_r;
  pkt_cnt_t deq_last_h_deq_plus_one_r;
  pkt_cnt_t deq_last_h_deq_plus_two_r;

  logic stat_valid_r;
  pkt_cnt_t stat_pkts_r;
  mig_state_e stat_state_r;

  logic tab_we;
  qid_t tab_waddr;
  enq_state_t tab_wdata;

  // read ports, with the bypass sources picked a cycle early
  assign rd_qid = i_stat_rd ? i_stat_qid : i_enq.qid;

  logic spill_unused;
  assign spill_unused = i_enq.spill;
  assign hit_wr_nxt = x_valid_r && (x_qid_r == i_enq.qid);
  assign hit_last_nxt = wr_valid_r && (wr_qid_r == i_enq.qid);
  assign hit_deq_wr_nxt = i_deq_x_valid && (i_deq_x_qid == i_enq.qid);
  assign hit_deq_last_nxt = i_deq_wr_valid && (i_deq_wr_qid == i_enq.qid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
      x_stat_r  <= 1'b0;
    end else begin
      x_valid_r <= i_enq_fire;
      x_stat_r  <= i_stat_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    x_qid_r <= rd_qid;
    x_desc_r <= i_enq.desc;
    x_id_r <= i_enq_id;
    x_op_r <= i_enq_op;
    x_hit_wr_r <= hit_wr_nxt;
    x_hit_last_r <= hit_last_nxt;
    x_hit_deq_wr_r <= hit_deq_wr_nxt;
    x_hit_deq_last_r <= hit_deq_last_nxt;
  end

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(ENQ_W)
  ) u_state (
      .i_clk  (i_clk),
      .i_re   (i_enq_fire || i_stat_rd),
      .i_raddr(rd_qid),
      .o_rdata(ram_state),
      .i_we   (tab_we),
      .i_waddr(tab_waddr),
      .i_wdata(tab_wdata)
  );

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DCNT_W)
  ) u_deq_count (
      .i_clk  (i_clk),
      .i_re   (i_enq_fire || i_stat_rd),
      .i_raddr(rd_qid),
      .o_rdata(ram_count),
      .i_we   (i_init_busy || i_deq_wr_valid),
      .i_waddr(i_init_busy ? i_init_qid : i_deq_wr_qid),
      .i_wdata(i_init_busy ? DEQ_COUNT_CLEAR : i_deq_wr_count)
  );

  // state stage: a launch of the same queue in this cycle goes first
  always_comb begin
    if (x_hit_wr_r) begin
      cur_state = wr_state;
    end else if (x_hit_last_r) begin
      cur_state = last_state_r;
    end else begin
      cur_state = ram_state;
    end

    if (x_hit_deq_wr_r) begin
      cur_h_deq = i_deq_wr_count.h_deq;
      cur_h_deq_plus_one = i_deq_wr_count.h_deq_plus_one;
      cur_h_deq_plus_two = i_deq_wr_count.h_deq_plus_two;
    end else if (x_hit_deq_last_r) begin
      cur_h_deq = deq_last_h_deq_r;
      cur_h_deq_plus_one = deq_last_h_deq_plus_one_r;
      cur_h_deq_plus_two = deq_last_h_deq_plus_two_r;
    end else begin
      cur_h_deq = ram_count.h_deq;
      cur_h_deq_plus_one = ram_count.h_deq_plus_one;
      cur_h_deq_plus_two = ram_count.h_deq_plus_two;
    end

    // equality against precomputed counts keeps a subtraction off this path
    if (i_same_queue) begin
      was_empty = (cur_state.h_enq == cur_h_deq_plus_one);
      was_one   = (cur_state.h_enq == cur_h_deq_plus_two);
    end else begin
      was_empty = (cur_state.h_enq == cur_h_deq);
      was_one   = (cur_state.h_enq == cur_h_deq_plus_one);
    end

    new_ref.id = x_id_r;
    new_ref.size.bytes = x_desc_r.bytes;
    new_ref.size.cells = x_desc_r.cells;

    new_state = cur_state;
    new_state.h_tail = x_id_r;
    new_state.h_enq = cur_state.h_enq + PKT_CNT_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      evt_valid_r  <= 1'b0;
      stat_valid_r <= 1'b0;
    end else begin
      wr_valid_r   <= x_valid_r;
      evt_valid_r  <= x_valid_r && was_empty && !i_same_queue;
      stat_valid_r <= x_stat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_qid_r <= x_qid_r;
    wr_state_r <= new_state;
    wr_first_r <= was_empty;
    wr_second_r <= was_one;
    wr_ref_r <= new_ref;
    wr_link_r <= !was_empty;
    wr_link_addr_r <= cur_state.h_tail;
    wr_desc_r <= x_desc_r;
    evt_r.qid <= x_qid_r;
    evt_r.backlog <= 1'b1;
    evt_r.head_bytes <= x_desc_r.bytes;
    evt_r.h_cells <= '0;

    last_state_r <= wr_state;
    deq_last_h_deq_r <= i_deq_wr_count.h_deq;
    deq_last_h_deq_plus_one_r <= i_deq_wr_count.h_deq_plus_one;
    deq_last_h_deq_plus_two_r <= i_deq_wr_count.h_deq_plus_two;

    stat_pkts_r <= (ram_state.h_enq - ram_count.h_deq) + (ram_state.t_enq - ram_count.t_deq);
    stat_state_r <= ram_state.mig;
  end

  // write stage: totals added here, off the state stage
  always_comb begin
    wr_state = wr_state_r;
    wr_state.cells_in = wr_state_r.cells_in + CELL_CNT_W'(wr_desc_r.cells);
    wr_state.bytes_in = wr_state_r.bytes_in + QBYTES_W'(wr_desc_r.bytes);
  end

  assign tab_we = i_init_busy || wr_valid_r;
  assign tab_waddr = i_init_busy ? i_init_qid : wr_qid_r;
  assign tab_wdata = i_init_busy ? ENQ_STATE_CLEAR : wr_state;

  assign o_x_valid = x_valid_r;
  assign o_x_qid = x_qid_r;
  assign o_x_bytes = x_desc_r.bytes;

  assign o_wr_valid = wr_valid_r;
  assign o_wr_qid = wr_qid_r;
  assign o_wr_h_enq = wr_state_r.h_enq;
  assign o_wr_first = wr_valid_r && wr_first_r;
  assign o_wr_second = wr_valid_r && wr_second_r;
  assign o_wr_ref = wr_ref_r;
  assign o_link_we = wr_valid_r && wr_link_r;
  assign o_link_addr = wr_link_addr_r;
  assign o_link_data = wr_ref_r;
  assign o_desc_we = wr_valid_r;
  assign o_desc_addr = wr_ref_r.id;
  assign o_desc_data = wr_desc_r;

  assign o_evt_valid = evt_valid_r;
  assign o_evt = evt_r;

  assign o_stat_valid = stat_valid_r;
  assign o_stat_pkts = stat_pkts_r;
  assign o_stat_state = stat_state_r;

`ifndef SYNTHESIS
  pkt_cnt_t held;
  assign held = cur_state.h_enq - cur_h_deq;

  a_enq_read_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enq_fire && i_stat_rd))
  else $error("sht_qm_enq: enqueue accepted in a status read cycle");
  a_enq_not_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_fire |-> !i_init_busy);
  a_enq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r |-> (x_op_r == ENQ_INGRESS));
  a_list_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> (held <= PKT_CNT_W'(NUM_DESC - 1)))
  else $error("sht_qm_enq: queue %0d holds %0d packets before a push", x_qid_r, held);
  a_same_queue_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && i_same_queue) |-> (held != '0))
  else $error("sht_qm_enq: launch of empty queue %0d seen by the enqueue side", x_qid_r);
  a_count_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> (cur_h_deq_plus_one == cur_h_deq + PKT_CNT_W'(1)) &&
      (cur_h_deq_plus_two == cur_h_deq + PKT_CNT_W'(2)));
  a_one_deq_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_valid_r |-> $onehot0(
      {x_hit_deq_wr_r, x_hit_deq_last_r, i_same_queue}
  ));
`endif

endmodule
