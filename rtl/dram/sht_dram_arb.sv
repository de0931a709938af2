module sht_dram_arb
  import sht_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_init_done,
    input  logic                        i_commit,
    output logic                        o_qcfg_rd_valid,
    output qid_t                        o_qcfg_rd_qid,
    input  qcfg_t                       i_qcfg,
    input  logic    [   NUM_QUEUES-1:0] i_rf_work,
    input  logic    [   NUM_QUEUES-1:0] i_sp_work,
    input  logic    [   NUM_QUEUES-1:0] i_rf_pend,
    input  logic    [   NUM_QUEUES-1:0] i_sp_pend,
    output logic                        o_rf_grant_valid,
    output qid_t                        o_rf_grant_qid,
    input  logic                        i_rf_result_valid,
    input  logic                        i_rf_result_used,
    output logic                        o_sp_grant_valid,
    output qid_t                        o_sp_grant_qid,
    input  logic                        i_sp_result_valid,
    input  logic                        i_sp_result_used,
    input  logic                        i_sp_aw_valid,
    output logic                        o_sp_aw_ready,
    input  logic    [     AXI_ID_W-1:0] i_sp_aw_id,
    input  logic    [   AXI_ADDR_W-1:0] i_sp_aw_addr,
    input  logic                        i_sp_w_valid,
    output logic                        o_sp_w_ready,
    input  logic    [   AXI_DATA_W-1:0] i_sp_w_data,
    input  logic                        i_sp_w_last,
    output logic                        o_sp_b_valid,
    output logic    [     AXI_ID_W-1:0] o_sp_b_id,
    output logic    [              1:0] o_sp_b_resp,
    input  logic                        i_rf_ar_valid,
    output logic                        o_rf_ar_ready,
    input  logic    [     AXI_ID_W-1:0] i_rf_ar_id,
    input  logic    [   AXI_ADDR_W-1:0] i_rf_ar_addr,
    input  logic    [MAX_READ_TAGS-1:0] i_rf_ar_cancel,
    output logic                        o_rf_ar_drop,
    output rd_tag_t                     o_rf_ar_drop_id,
    output logic                        o_rf_r_valid,
    input  logic                        i_rf_r_ready,
    output logic    [     AXI_ID_W-1:0] o_rf_r_id,
    output logic    [   AXI_DATA_W-1:0] o_rf_r_data,
    output logic    [              1:0] o_rf_r_resp,
    output logic                        o_rf_r_last,
    input  logic                        i_bk_aw_valid,
    output logic                        o_bk_aw_ready,
    input  logic    [   AXI_ADDR_W-1:0] i_bk_aw_addr,
    input  logic                        i_bk_w_valid,
    output logic                        o_bk_w_ready,
    input  logic    [   AXI_DATA_W-1:0] i_bk_w_data,
    input  logic                        i_bk_w_last,
    output logic                        o_bk_b_valid,
    output logic    [              1:0] o_bk_b_resp,
    input  logic                        i_bk_ar_valid,
    output logic                        o_bk_ar_ready,
    input  logic    [   AXI_ADDR_W-1:0] i_bk_ar_addr,
    output logic                        o_bk_r_valid,
    output logic    [   AXI_DATA_W-1:0] o_bk_r_data,
    output logic    [              1:0] o_bk_r_resp,
    output logic                        o_bk_r_last,
    output logic                        o_axi_awvalid,
    input  logic                        i_axi_awready,
    output logic    [     AXI_ID_W-1:0] o_axi_awid,
    output logic    [   AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic    [              7:0] o_axi_awlen,
    output logic    [              2:0] o_axi_awsize,
    output logic    [              1:0] o_axi_awburst,
    output logic                        o_axi_wvalid,
    input  logic                        i_axi_wready,
    output logic    [   AXI_DATA_W-1:0] o_axi_wdata,
    output logic    [   AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                        o_axi_wlast,
    input  logic                        i_axi_bvalid,
    output logic                        o_axi_bready,
    input  logic    [     AXI_ID_W-1:0] i_axi_bid,
    input  logic    [              1:0] i_axi_bresp,
    output logic                        o_axi_arvalid,
    input  logic                        i_axi_arready,
    output logic    [     AXI_ID_W-1:0] o_axi_arid,
    output logic    [   AXI_ADDR_W-1:0] o_axi_araddr,
    output logic    [              7:0] o_axi_arlen,
    output logic    [              2:0] o_axi_arsize,
    output logic    [              1:0] o_axi_arburst,
    input  logic                        i_axi_rvalid,
    output logic                        o_axi_rready,
    input  logic    [     AXI_ID_W-1:0] i_axi_rid,
    input  logic    [   AXI_DATA_W-1:0] i_axi_rdata,
    input  logic    [              1:0] i_axi_rresp,
    input  logic                        i_axi_rlast
);

  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam int unsigned W_ORDER_CNT_W = $clog2(W_ORDER_DEPTH + 1);
  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam logic [7:0] BURST_LEN = 8'(DRAM_BURST_BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  // cycles from a failing spill write response until refill shows its queue's reads cancelled
  localparam int unsigned WR_ERR_LAT = 4;

  typedef struct packed {
    logic ring;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
  } addr_req_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
  } ar_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } w_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;

  // queue scheduling
  sht_dram_arb_dwrr u_dwrr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_commit         (i_commit),
      .o_qcfg_rd_valid  (o_qcfg_rd_valid),
      .o_qcfg_rd_qid    (o_qcfg_rd_qid),
      .i_qcfg           (i_qcfg),
      .i_rf_work        (i_rf_work),
      .i_sp_work        (i_sp_work),
      .i_rf_pend        (i_rf_pend),
      .i_sp_pend        (i_sp_pend),
      .o_rf_grant_valid (o_rf_grant_valid),
      .o_rf_grant_qid   (o_rf_grant_qid),
      .i_rf_result_valid(i_rf_result_valid),
      .i_rf_result_used (i_rf_result_used),
      .o_sp_grant_valid (o_sp_grant_valid),
      .o_sp_grant_qid   (o_sp_grant_qid),
      .i_sp_result_valid(i_sp_result_valid),
      .i_sp_result_used (i_sp_result_used)
  );

  // write address: ring first, then spill
  addr_req_t aw_in;
  addr_req_t aw_head;
  logic aw_full;
  logic aw_empty;
  logic [BUF_CNT_W-1:0] aw_count;
  logic aw_room;
  logic aw_push;
  logic aw_pop;
  logic w_order_push;
  logic w_order_pop;
  logic w_order_ring;
  logic w_order_empty;
  logic [W_ORDER_CNT_W-1:0] w_order_count;

  // every address in the buffer must find a place in the W order
  assign aw_room = (w_order_count + W_ORDER_CNT_W'(aw_count)) < W_ORDER_CNT_W'(W_ORDER_DEPTH);
  assign o_bk_aw_ready = i_init_done && !aw_full && aw_room;
  assign o_sp_aw_ready = i_init_done && !aw_full && aw_room && !i_bk_aw_valid;
  assign aw_push = (i_bk_aw_valid && o_bk_aw_ready) || (i_sp_aw_valid && o_sp_aw_ready);
  assign aw_in = '{
          ring: i_bk_aw_valid,
          id: i_bk_aw_valid ? AXI_RING_ID : i_sp_aw_id,
          addr: i_bk_aw_valid ? i_bk_aw_addr : i_sp_aw_addr
      };
  assign aw_pop = !aw_empty && i_axi_awready;

  sht_dram_arb_buf #(
      .WIDTH($bits(addr_req_t))
  ) u_aw_buf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (aw_push),
      .i_data    (aw_in),
      .o_full    (aw_full),
      .i_pop     (aw_pop),
      .o_data    (aw_head),
      .o_empty   (aw_empty),
      .o_count   (aw_count),
      .o_full_nxt()
  );

  // source of each burst on the bus, in address order, so W never leads its AW
  assign w_order_push = aw_pop;

  sht_fifo #(
      .DEPTH(W_ORDER_DEPTH),
      .WIDTH(1)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_order_push),
      .i_data (aw_head.ring),
      .o_full (),
      .i_pop  (w_order_pop),
      .o_data (w_order_ring),
      .o_empty(w_order_empty),
      .o_count(w_order_count)
  );

  // write data: whole bursts in address order
  w_beat_t w_in;
  w_beat_t w_head;
  logic w_full;
  logic w_empty;
  logic w_push;
  logic w_pop;

  assign o_bk_w_ready = !w_full && !w_order_empty && w_order_ring;
  assign o_sp_w_ready = !w_full && !w_order_empty && !w_order_ring;
  assign w_push = (i_bk_w_valid && o_bk_w_ready) || (i_sp_w_valid && o_sp_w_ready);
  assign w_in = w_order_ring ?
      '{data: i_bk_w_data, last: i_bk_w_last} :
      '{data: i_sp_w_data, last: i_sp_w_last};
  assign w_order_pop = w_push && w_in.last;
  assign w_pop = !w_empty && i_axi_wready;

  sht_dram_arb_buf #(
      .WIDTH($bits(w_beat_t))
  ) u_w_buf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (w_push),
      .i_data    (w_in),
      .o_full    (w_full),
      .i_pop     (w_pop),
      .o_data    (w_head),
      .o_empty   (w_empty),
      .o_count   (),
      .o_full_nxt()
  );

  // write response by ID
  logic b_valid_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic [1:0] b_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_axi_bvalid && o_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid) begin
      b_id_r   <= i_axi_bid;
      b_resp_r <= i_axi_bresp;
    end
  end

  assign o_bk_b_valid = b_valid_r && (b_id_r == AXI_RING_ID);
  assign o_bk_b_resp  = b_resp_r;
  assign o_sp_b_valid = b_valid_r && (b_id_r != AXI_RING_ID);
  assign o_sp_b_id    = b_id_r;
  assign o_sp_b_resp  = b_resp_r;

  // read address: ring first, then refill
  ar_req_t ar_in;
  ar_req_t ar_head;
  ar_req_t ar_out_r;
  logic ar_valid_r;
  logic ar_full;
  logic ar_empty;
  logic ar_push;
  logic ar_out_free;
  logic ar_head_refill;
  logic ar_in_refill;
  logic ar_head_ok;
  logic ar_in_ok;
  logic ar_load;
  logic ar_bypass;
  logic ar_buf_push;
  logic ar_drop;
  logic ar_pop;
  logic [BUF_CNT_W-1:0] r_err_cnt_r;
  logic [BUF_CNT_W-1:0] r_err_cnt_nxt;
  logic r_err_out_r;
  logic [1:0] r_err_tail_nxt;
  logic r_err_in;
  logic r_err_out;
  logic [WR_ERR_LAT-2:0] wr_err_tail_r;
  logic [WR_ERR_LAT-1:0] wr_err_tail_nxt;
  logic wr_err_in;
  logic rf_err_hold_nxt;

  assign o_bk_ar_ready = i_init_done && !ar_full;
  assign o_rf_ar_ready = i_init_done && !ar_full && !i_bk_ar_valid;
  assign ar_push = (i_bk_ar_valid && o_bk_ar_ready) || (i_rf_ar_valid && o_rf_ar_ready);
  assign ar_in = '{
          id: i_bk_ar_valid ? AXI_RING_ID : i_rf_ar_id,
          addr: i_bk_ar_valid ? i_bk_ar_addr : i_rf_ar_addr
      };

  sht_fifo #(
      .DEPTH(BUF_DEPTH),
      .WIDTH($bits(ar_req_t))
  ) u_ar_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_buf_push),
      .i_data (ar_in),
      .o_full (ar_full),
      .i_pop  (ar_pop),
      .o_data (ar_head),
      .o_empty(ar_empty),
      .o_count()
  );

  // ARVALID and the address leave from the output register. A read is loaded there only
  // when it may be shown in the next cycle: not cancelled now, and no hold next cycle. A
  // cancel that refill raises in the next cycle always comes with a hold in that cycle.
  assign ar_out_free = !ar_valid_r || i_axi_arready;
  assign ar_head_refill = !ar_empty && (ar_head.id != AXI_RING_ID);
  assign ar_in_refill = !i_bk_ar_valid;
  assign ar_drop = ar_head_refill && i_rf_ar_cancel[rd_tag_t'(ar_head.id)];
  assign ar_head_ok = !ar_empty && !ar_drop && !(ar_head_refill && rf_err_hold_nxt);
  assign ar_in_ok = ar_push
      && !(ar_in_refill && (rf_err_hold_nxt || i_rf_ar_cancel[rd_tag_t'(i_rf_ar_id)]));
  assign ar_bypass = ar_out_free && ar_empty && ar_in_ok;
  assign ar_load = ar_out_free && (ar_head_ok || ar_bypass);
  assign ar_buf_push = ar_push && !ar_bypass;
  assign ar_pop = ar_drop || (ar_load && !ar_empty);
  assign o_rf_ar_drop = ar_drop;
  assign o_rf_ar_drop_id = rd_tag_t'(ar_head.id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_out_free) begin
      ar_valid_r <= ar_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_out_r <= ar_empty ? ar_in : ar_head;
    end
  end

  // read data through a two-beat buffer, so RREADY is a register
  r_beat_t r_in;
  r_beat_t r_head;
  logic r_empty;
  logic r_push;
  logic r_pop;
  logic r_ring;
  logic r_full_nxt;

  assign r_in   = '{id: i_axi_rid, data: i_axi_rdata, resp: i_axi_rresp, last: i_axi_rlast};
  assign r_push = i_axi_rvalid && o_axi_rready;
  assign r_ring = r_head.id == AXI_RING_ID;
  assign r_pop  = !r_empty && (r_ring || i_rf_r_ready);

  sht_dram_arb_buf #(
      .WIDTH($bits(r_beat_t))
  ) u_r_buf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (r_push),
      .i_data    (r_in),
      .o_full    (),
      .i_pop     (r_pop),
      .o_data    (r_head),
      .o_empty   (r_empty),
      .o_count   (),
      .o_full_nxt(r_full_nxt)
  );

  assign o_bk_r_valid = !r_empty && r_ring;
  assign o_bk_r_data  = r_head.data;
  assign o_bk_r_resp  = r_head.resp;
  assign o_bk_r_last  = r_head.last;
  assign o_rf_r_valid = !r_empty && !r_ring;
  assign o_rf_r_id    = r_head.id;
  assign o_rf_r_data  = r_head.data;
  assign o_rf_r_resp  = r_head.resp;
  assign o_rf_r_last  = r_head.last;

  // A failing refill beat may be a header read for the second time, whose queue refill
  // abandons. Refill shows the queue's tags cancelled two cycles after the beat leaves the
  // buffer, so no refill read is shown for the first time until then.
  assign r_err_in  = r_push && (i_axi_rid != AXI_RING_ID) && (i_axi_rresp != 2'b00);
  assign r_err_out = r_pop && !r_ring && (r_head.resp != 2'b00);
  assign r_err_cnt_nxt = r_err_cnt_r + BUF_CNT_W'(r_err_in) - BUF_CNT_W'(r_err_out);
  assign r_err_tail_nxt = {r_err_out_r, r_err_out};

  // Only the spill engine knows the queue of a failing spill write. It sends the queue to
  // refill, which shows the queue's reads cancelled four cycles after the response, and until
  // then no refill read is shown for the first time.
  assign wr_err_in = i_axi_bvalid && o_axi_bready && (i_axi_bid != AXI_RING_ID)
      && (i_axi_bresp != 2'b00);
  assign wr_err_tail_nxt = {wr_err_tail_r, wr_err_in};
  assign rf_err_hold_nxt = (r_err_cnt_nxt != '0) || (r_err_tail_nxt != '0)
      || (wr_err_tail_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_err_cnt_r   <= '0;
      r_err_out_r   <= 1'b0;
      wr_err_tail_r <= '0;
    end else begin
      r_err_cnt_r   <= r_err_cnt_nxt;
      r_err_out_r   <= r_err_out;
      wr_err_tail_r <= wr_err_tail_nxt[WR_ERR_LAT-2:0];
    end
  end

  // ready outputs from flops, a cycle after INIT_DONE
  logic b_ready_r;
  logic r_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_ready_r <= 1'b0;
      r_ready_r <= 1'b0;
    end else begin
      b_ready_r <= i_init_done;
      r_ready_r <= i_init_done && !r_full_nxt;
    end
  end

  // Master ports from flops, quiet in reset and before INIT_DONE. The valids and readies are
  // gated by the reset port as well, so that they are low in the first cycle of a reset.
  assign o_axi_awvalid = i_rst_n && !aw_empty;
  assign o_axi_awid    = aw_head.id;
  assign o_axi_awaddr  = aw_head.addr;
  assign o_axi_awlen   = BURST_LEN;
  assign o_axi_awsize  = BURST_SIZE;
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_wvalid  = i_rst_n && !w_empty;
  assign o_axi_wdata   = w_head.data;
  assign o_axi_wstrb   = '1;
  assign o_axi_wlast   = w_head.last;
  assign o_axi_bready  = i_rst_n && b_ready_r;
  assign o_axi_arvalid = i_rst_n && ar_valid_r;
  assign o_axi_arid    = ar_out_r.id;
  assign o_axi_araddr  = ar_out_r.addr;
  assign o_axi_arlen   = BURST_LEN;
  assign o_axi_arsize  = BURST_SIZE;
  assign o_axi_arburst = BURST_INCR;
  assign o_axi_rready  = i_rst_n && r_ready_r;

`ifndef SYNTHESIS
  // hold of the current cycle, and a read already shown
  logic rf_err_hold_r;
  logic ar_shown_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rf_err_hold_r <= 1'b0;
      ar_shown_r <= 1'b0;
    end else begin
      rf_err_hold_r <= rf_err_hold_nxt;
      ar_shown_r <= o_axi_arvalid && !i_axi_arready;
    end
  end

  // outstanding bursts per user
  int unsigned sp_writes;
  int unsigned ring_writes;
  int unsigned rf_reads;
  int unsigned ring_reads;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_writes   <= 0;
      ring_writes <= 0;
      rf_reads    <= 0;
      ring_reads  <= 0;
    end else begin
      sp_writes <= sp_writes + 32'(o_axi_awvalid && i_axi_awready && o_axi_awid != AXI_RING_ID)
          - 32'(i_axi_bvalid && i_axi_bid != AXI_RING_ID);
      ring_writes <= ring_writes + 32'(o_axi_awvalid && i_axi_awready && o_axi_awid == AXI_RING_ID)
          - 32'(i_axi_bvalid && i_axi_bid == AXI_RING_ID);
      rf_reads <= rf_reads + 32'(o_axi_arvalid && i_axi_arready && o_axi_arid != AXI_RING_ID)
          - 32'(r_push && i_axi_rlast && i_axi_rid != AXI_RING_ID);
      ring_reads <= ring_reads + 32'(o_axi_arvalid && i_axi_arready && o_axi_arid == AXI_RING_ID)
          - 32'(r_push && i_axi_rlast && i_axi_rid == AXI_RING_ID);
    end
  end

  a_sp_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sp_writes <= MAX_WRITE_BURSTS);
  a_ring_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_writes <= 1);
  a_rf_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rf_reads <= MAX_READ_TAGS);
  a_ring_read_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_reads <= 1);
  a_sp_aw_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_aw_valid |-> i_sp_aw_id < AXI_ID_W'(MAX_WRITE_BURSTS));
  a_rf_ar_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rf_ar_valid |-> i_rf_ar_id < AXI_ID_W'(MAX_READ_TAGS));
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid |-> i_axi_bid == AXI_RING_ID || i_axi_bid < AXI_ID_W'(MAX_WRITE_BURSTS))
  else $error("sht_dram_arb: write response with unused ID %0d", i_axi_bid);
  a_r_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid |-> i_axi_rid <= AXI_RING_ID)
  else $error("sht_dram_arb: read data with unused ID %0d", i_axi_rid);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awid
  ));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arid
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));
  a_w_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_order_push |-> w_order_count < W_ORDER_CNT_W'(W_ORDER_DEPTH));
  // a refill read leaves the buffer unseen when cancelled, and waits out a failing write
  a_rf_first_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && (o_axi_arid != AXI_RING_ID) && !ar_shown_r |->
      !i_rf_ar_cancel[rd_tag_t'(o_axi_arid)] && !rf_err_hold_r)
  else $error("sht_dram_arb: refill read %0d shown for the first time while withdrawn", o_axi_arid);
  a_idle_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done |-> !o_axi_awvalid && !o_axi_arvalid && !o_axi_wvalid && !o_axi_bready &&
      !o_axi_rready);
`endif

endmodule
