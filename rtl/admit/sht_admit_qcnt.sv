module sht_admit_qcnt
  import sht_pkg::*;
  import sht_admit_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    output logic       o_init_done,
    input  logic       i_rd_valid,
    input  qid_t       i_rd_qid,
    output qcnt_t      o_rd_charge,
    output qcnt_t      o_rd_credit,
    input  logic       i_chg_valid,
    input  qid_t       i_chg_qid,
    input  qcnt_t      i_chg_value,
    input  logic       i_rel_valid,
    input  qid_t       i_rel_qid,
    input  pkt_cells_t i_rel_cells,
    input  logic       i_rel_min,
    output logic       o_rel_apply
);

  localparam int unsigned QID_CNT_W = QID_W + 1;

  // clear of the per-queue rams after reset
  logic [QID_CNT_W-1:0] init_count_r;
  logic [QID_CNT_W-1:0] init_count_nxt;
  logic init_done_r;
  logic init_done_nxt;
  qid_t init_qid;

  // release read-modify-write
  logic rel_valid_r;
  qid_t rel_qid_r;
  pkt_cells_t rel_cells_r;
  logic rel_min_r;
  qcnt_t credit_rd;
  qcnt_t credit_base;
  qcnt_t credit_new;
  logic last_valid_r;
  qid_t last_qid_r;
  qcnt_t last_value_r;

  // ram write ports
  logic chg_we;
  qid_t chg_waddr;
  qcnt_t chg_wdata;
  logic credit_we;
  qid_t credit_waddr;
  qcnt_t credit_wdata;

  assign init_qid = init_count_r[QID_W-1:0];
  assign init_done_nxt = init_count_r[QID_W];
  assign init_count_nxt = init_done_nxt ? init_count_r : init_count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
      init_done_r  <= 1'b0;
    end else begin
      init_count_r <= init_count_nxt;
      init_done_r  <= init_done_nxt;
    end
  end

  assign o_init_done = init_done_r;

  // release pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r  <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      rel_valid_r  <= i_rel_valid;
      last_valid_r <= rel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rel_valid) begin
      rel_qid_r   <= i_rel_qid;
      rel_cells_r <= i_rel_cells;
      rel_min_r   <= i_rel_min;
    end
    if (rel_valid_r) begin
      last_qid_r   <= rel_qid_r;
      last_value_r <= credit_new;
    end
  end

  // the previous release wrote this queue while it was being read
  assign credit_base = (last_valid_r && last_qid_r == rel_qid_r) ? last_value_r : credit_rd;

  always_comb begin
    credit_new = credit_base;
    credit_new.onchip = credit_base.onchip + CELL_CNT_W'(rel_cells_r);
    if (rel_min_r) begin
      credit_new.min = credit_base.min + CELL_CNT_W'(rel_cells_r);
    end
  end

  assign o_rel_apply = rel_valid_r;

  // write ports
  assign chg_we = init_done_r ? i_chg_valid : 1'b1;
  assign chg_waddr = init_done_r ? i_chg_qid : init_qid;
  assign chg_wdata = init_done_r ? i_chg_value : '0;
  assign credit_we = init_done_r ? rel_valid_r : 1'b1;
  assign credit_waddr = init_done_r ? rel_qid_r : init_qid;
  assign credit_wdata = init_done_r ? credit_new : '0;

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(QCNT_W)
  ) u_charge (
      .i_clk  (i_clk),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_qid),
      .o_rdata(o_rd_charge),
      .i_we   (chg_we),
      .i_waddr(chg_waddr),
      .i_wdata(chg_wdata)
  );

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(QCNT_W)
  ) u_credit (
      .i_clk  (i_clk),
      .i_re   (i_rel_valid),
      .i_raddr(i_rel_qid),
      .o_rdata(credit_rd),
      .i_we   (credit_we),
      .i_waddr(credit_waddr),
      .i_wdata(credit_wdata)
  );

  // copy of the credits for the decision read port
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(QCNT_W)
  ) u_credit_copy (
      .i_clk  (i_clk),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_qid),
      .o_rdata(o_rd_credit),
      .i_we   (credit_we),
      .i_waddr(credit_waddr),
      .i_wdata(credit_wdata)
  );

`ifndef SYNTHESIS
  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_rd_valid && !i_chg_valid && !i_rel_valid)
  else $error("sht_admit_qcnt: counter access before the rams are cleared");
  a_init_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      init_done_r
  ) |-> $past(
      init_count_r, 1
  ) == QID_CNT_W'(NUM_QUEUES));
  a_release_applied_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_valid |=> credit_we);
`endif

endmodule
