module sht_dram_blk_ring
  import sht_pkg::*;
#(
    parameter  int unsigned ROW_PTR_W   = 5,
    localparam int unsigned ENTRY_BITS  = 32,
    localparam int unsigned ROW_ENTRIES = AXI_DATA_W / ENTRY_BITS,
    localparam int unsigned CACHE_ROW_W = ROW_ENTRIES * DRAM_BLK_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // region: a burst of a previous region only finishes its handshakes
    input logic i_void,
    input logic i_region_change,

    // ring write of tail cache rows
    input  logic                   i_wr_want,
    input  logic [ AXI_ADDR_W-1:0] i_wr_addr,
    input  logic [  ROW_PTR_W-1:0] i_wr_row,
    input  logic                   i_wr_hold,
    output logic                   o_wr_live,
    output logic                   o_wr_done,
    output logic                   o_wr_ok,
    output logic                   o_wr_lost,
    output logic                   o_tail_re,
    output logic [  ROW_PTR_W-1:0] o_tail_raddr,
    input  logic [CACHE_ROW_W-1:0] i_tail_rdata,

    // ring read into head cache rows
    input  logic                  i_rd_want,
    input  logic [AXI_ADDR_W-1:0] i_rd_addr,
    input  logic [ ROW_PTR_W-1:0] i_rd_row,
    output logic                  o_rd_start,
    output logic                  o_rd_live,
    output logic                  o_rd_ok,
    output logic                  o_rd_lost,
    output logic                  o_head_we,
    output logic [ ROW_PTR_W-1:0] o_head_waddr,

    // AXI
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic                  o_w_last,
    input  logic                  i_b_valid,
    input  logic [           1:0] i_b_resp,
    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    input  logic                  i_r_valid,
    input  logic [           1:0] i_r_resp,
    input  logic                  i_r_last,
    output logic                  o_bresp_err,
    output logic                  o_rresp_err
);

  localparam int unsigned BEAT_W = $clog2(DRAM_BURST_BEATS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [ROW_ENTRIES-1:0][DRAM_BLK_W-1:0] row_t;

  function automatic logic [AXI_DATA_W-1:0] beat_of_row(row_t row);
    logic [AXI_DATA_W-1:0] beat;
    for (int i = 0; i < int'(ROW_ENTRIES); i++) begin
      beat[i*ENTRY_BITS+:ENTRY_BITS] = ENTRY_BITS'(row[i]);
    end
    return beat;
  endfunction

  // ring write
  logic wr_busy_r;
  logic wr_stale_r;
  logic wr_void;
  logic wr_start;
  logic wr_done;
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic w_open_r;
  logic [ROW_PTR_W-1:0] w_row_r;
  logic [BEAT_W-1:0] w_issued_r;
  logic [BEAT_W-1:0] w_sent_r;
  logic w_inflight_r;
  logic w_read;
  logic w_pop;
  logic w_fifo_empty;
  logic [1:0] w_fifo_count;
  row_t w_fifo_data;

  // ring read
  logic rd_busy_r;
  logic rd_stale_r;
  logic rd_void;
  logic rd_start;
  logic rd_done;
  logic rd_err_r;
  logic rd_bad;
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [ROW_PTR_W-1:0] rd_row_r;
  logic [BEAT_W-1:0] rd_beat_r;

  // errors
  logic bresp_err_r;
  logic rresp_err_r;

  assign wr_void = wr_stale_r || i_void;
  assign rd_void = rd_stale_r || i_void;

  // ring write of the eight oldest tail rows
  assign wr_start = !wr_busy_r && i_wr_want;
  assign w_pop = !w_fifo_empty && i_w_ready;
  assign w_read = w_open_r && !i_wr_hold && (w_issued_r != BEAT_W'(DRAM_BURST_BEATS)) &&
      ({1'b0, w_fifo_count} + 3'(w_inflight_r) < 3'd2 + 3'(w_pop));
  assign wr_done = wr_busy_r && i_b_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r <= 1'b0;
      wr_stale_r <= 1'b0;
      aw_valid_r <= 1'b0;
      w_open_r <= 1'b0;
      w_issued_r <= '0;
      w_sent_r <= '0;
      w_inflight_r <= 1'b0;
    end else begin
      w_inflight_r <= w_read;
      if (wr_start) begin
        wr_busy_r  <= 1'b1;
        wr_stale_r <= 1'b0;
        aw_valid_r <= 1'b1;
        w_issued_r <= '0;
        w_sent_r   <= '0;
      end
      if (i_region_change) begin
        wr_stale_r <= 1'b1;
      end
      if (aw_valid_r && i_aw_ready) begin
        aw_valid_r <= 1'b0;
        w_open_r   <= 1'b1;
      end
      if (w_read) begin
        w_issued_r <= w_issued_r + 1'b1;
      end
      if (w_pop) begin
        w_sent_r <= w_sent_r + 1'b1;
        if (w_sent_r == BEAT_W'(DRAM_BURST_BEATS - 1)) begin
          w_open_r <= 1'b0;
        end
      end
      if (wr_done) begin
        wr_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_start) begin
      aw_addr_r <= i_wr_addr;
      w_row_r   <= i_wr_row;
    end
  end

  sht_fifo #(
      .DEPTH(2),
      .WIDTH(CACHE_ROW_W)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_inflight_r),
      .i_data (i_tail_rdata),
      .o_full (),
      .i_pop  (w_pop),
      .o_data (w_fifo_data),
      .o_empty(w_fifo_empty),
      .o_count(w_fifo_count)
  );

  assign o_wr_live = wr_busy_r && !wr_stale_r;
  assign o_wr_done = wr_done && !wr_void;
  assign o_wr_ok = wr_done && !wr_void && (i_b_resp == RESP_OKAY);
  assign o_wr_lost = wr_done && !wr_void && (i_b_resp != RESP_OKAY);
  assign o_tail_re = w_read;
  assign o_tail_raddr = w_row_r + ROW_PTR_W'(w_issued_r);

  assign o_aw_valid = aw_valid_r;
  assign o_aw_addr = aw_addr_r;
  assign o_w_valid = !w_fifo_empty;
  assign o_w_data = beat_of_row(w_fifo_data);
  assign o_w_last = w_sent_r == BEAT_W'(DRAM_BURST_BEATS - 1);

  // ring read into the head cache
  assign rd_start = !rd_busy_r && i_rd_want;
  assign rd_bad = i_r_resp != RESP_OKAY;
  assign rd_done = rd_busy_r && i_r_valid && i_r_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_stale_r <= 1'b0;
      ar_valid_r <= 1'b0;
      rd_beat_r  <= '0;
      rd_err_r   <= 1'b0;
    end else begin
      if (rd_start) begin
        rd_busy_r  <= 1'b1;
        rd_stale_r <= 1'b0;
        ar_valid_r <= 1'b1;
        rd_beat_r  <= '0;
        rd_err_r   <= 1'b0;
      end
      if (i_region_change) begin
        rd_stale_r <= 1'b1;
      end
      if (ar_valid_r && i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end
      if (rd_busy_r && i_r_valid) begin
        rd_beat_r <= rd_beat_r + 1'b1;
        rd_err_r  <= rd_err_r || rd_bad;
      end
      if (rd_done) begin
        rd_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_start) begin
      ar_addr_r <= i_rd_addr;
      rd_row_r  <= i_rd_row;
    end
  end

  assign o_rd_start = rd_start;
  assign o_rd_live = rd_busy_r && !rd_stale_r;
  assign o_rd_ok = rd_done && !rd_void && !rd_err_r && !rd_bad;
  assign o_rd_lost = rd_done && !rd_void && (rd_err_r || rd_bad);
  assign o_head_we = rd_busy_r && i_r_valid && !rd_void;
  assign o_head_waddr = rd_row_r + ROW_PTR_W'(rd_beat_r);

  assign o_ar_valid = ar_valid_r;
  assign o_ar_addr = ar_addr_r;

  // error pulses, whatever the region
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bresp_err_r <= 1'b0;
      rresp_err_r <= 1'b0;
    end else begin
      bresp_err_r <= wr_done && (i_b_resp != RESP_OKAY);
      rresp_err_r <= rd_done && (rd_err_r || rd_bad);
    end
  end

  assign o_bresp_err = bresp_err_r;
  assign o_rresp_err = rresp_err_r;

`ifndef SYNTHESIS
  a_w_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_inflight_r |-> (w_fifo_count < 2'd2) || w_pop);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> rd_busy_r && !ar_valid_r)
  else $error("sht_dram_blk_ring: ring read data with no ring read outstanding");
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> i_r_last == (rd_beat_r == BEAT_W'(DRAM_BURST_BEATS - 1)))
  else $error("sht_dram_blk_ring: ring read last beat out of place");
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> wr_busy_r && !aw_valid_r && !w_open_r)
  else $error("sht_dram_blk_ring: ring write response with no ring write outstanding");
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_valid |-> w_open_r);
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw_addr
  ));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar_addr
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w_data
  ) && $stable(
      o_w_last
  ));
  a_aw_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> o_aw_addr[8:0] == '0);
  a_ar_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> o_ar_addr[8:0] == '0);
`endif

endmodule
