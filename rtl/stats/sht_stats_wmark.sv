module sht_stats_wmark
  import sht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input qid_t i_clear_qid,

    input logic      i_occ_valid,
    input qid_t      i_occ_qid,
    input cell_cnt_t i_occ_cells,

    // clear-on-read, restarting from i_rd_restart
    input  logic      i_rd_valid,
    input  qid_t      i_rd_qid,
    input  cell_cnt_t i_rd_restart,
    output logic      o_busy,
    output logic      o_rd_valid,
    output cell_cnt_t o_rd_value
);

  // slot of this cycle
  logic occ_hold;
  logic skid_valid_r;
  qid_t skid_qid_r;
  cell_cnt_t skid_cells_r;
  logic op_valid;
  logic op_read;
  qid_t op_qid;
  cell_cnt_t op_value;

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

  // A read takes the slot and an occupancy of the same cycle waits in the skid, so it counts
  // after the restart. o_busy holds the next read while the skid is full, so a waiting occupancy
  // never crosses a later read of its own queue.
  assign occ_hold = i_rd_valid && i_occ_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else if (occ_hold) begin
      skid_valid_r <= 1'b1;
    end else if (!i_rd_valid && !i_occ_valid) begin
      skid_valid_r <= 1'b0;
    end
    if (occ_hold) begin
      skid_qid_r   <= i_occ_qid;
      skid_cells_r <= i_occ_cells;
    end
  end

  assign o_busy = skid_valid_r;

  always_comb begin
    op_valid = i_rd_valid || i_occ_valid || skid_valid_r;
    op_read  = i_rd_valid;
    op_qid   = i_occ_qid;
    op_value = i_occ_cells;
    if (i_rd_valid) begin
      op_qid   = i_rd_qid;
      op_value = i_rd_restart;
    end else if (!i_occ_valid) begin
      op_qid   = skid_qid_r;
      op_value = skid_cells_r;
    end
  end

  // read, then compare with the forwarded value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= op_valid;
    end
    if (op_valid) begin
      b_read_r <= op_read;
      b_qid_r <= op_qid;
      b_value_r <= op_value;
      b_from_w_r <= b_valid_r && b_qid_r == op_qid;
      b_from_h1_r <= w_valid_r && w_qid_r == op_qid;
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
      .i_re   (op_valid),
      .i_raddr(op_qid),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

`ifndef SYNTHESIS
  a_no_update_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> !i_occ_valid && !i_rd_valid && !w_valid_r)
  else $error("sht_stats_wmark: update while the watermarks are cleared");
  a_never_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r && !b_read_r |-> b_new >= b_old);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_read_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_rd_valid |-> ##2 o_rd_valid);
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_hold |-> !skid_valid_r)
  else $error("sht_stats_wmark: second occupancy held back");
`endif

endmodule
