module sht_stats_wmark
  import sht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input qid_t i_clear_qid,

    // occupancy, or with i_read a clear-on-read that restarts from i_value
    input logic      i_valid,
    input logic      i_read,
    input qid_t      i_qid,
    input cell_cnt_t i_value,

    output logic      o_rd_valid,
    output cell_cnt_t o_rd_value
);

  cell_cnt_t ram_rdata;

  // stage b: compare
  logic b_valid_r;
  logic b_read_r;
  qid_t b_qid_r;
  cell_cnt_t b_value_r;
  logic b_from_w_r;
  logic b_from_h1_r;
  cell_cnt_t b_old;
  cell_cnt_t b_new;

  // stage w: ram write, then one cycle of history
  logic w_valid_r;
  qid_t w_qid_r;
  cell_cnt_t w_value_r;
  cell_cnt_t h1_value_r;
  logic rd_valid_r;
  cell_cnt_t rd_value_r;

  logic ram_we;
  qid_t ram_waddr;
  cell_cnt_t ram_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_valid;
    end
    if (i_valid) begin
      b_read_r <= i_read;
      b_qid_r <= i_qid;
      b_value_r <= i_value;
      b_from_w_r <= b_valid_r && b_qid_r == i_qid;
      b_from_h1_r <= w_valid_r && w_qid_r == i_qid;
    end
  end

  always_comb begin
    if (b_from_w_r) begin
      b_old = w_value_r;
    end else if (b_from_h1_r) begin
      b_old = h1_value_r;
    end else begin
      b_old = ram_rdata;
    end
  end

  assign b_new = (b_read_r || b_value_r > b_old) ? b_value_r : b_old;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r  <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      w_valid_r  <= b_valid_r;
      rd_valid_r <= b_valid_r && b_read_r;
    end
    if (b_valid_r) begin
      w_qid_r   <= b_qid_r;
      w_value_r <= b_new;
    end
    if (b_valid_r && b_read_r) begin
      rd_value_r <= b_old;
    end
    h1_value_r <= w_value_r;
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_value = rd_value_r;

  assign ram_we = i_clear || w_valid_r;
  assign ram_waddr = i_clear ? i_clear_qid : w_qid_r;
  assign ram_wdata = i_clear ? '0 : w_value_r;

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CELL_CNT_W)
  ) u_wmark (
      .i_clk  (i_clk),
      .i_re   (i_valid),
      .i_raddr(i_qid),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

`ifndef SYNTHESIS
  a_no_update_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_valid && !w_valid_r)
  else $error("sht_stats_wmark: update while the watermarks are cleared");
  a_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r && !b_read_r |-> b_new >= b_old);
  a_read_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_read |-> ##2 o_rd_valid);
`endif

endmodule
