module sht_admit_qcnt
  import sht_pkg::*;
  import sht_admit_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    output logic       o_init_done,
    input  logic       i_rd_valid,
    input  qid_t       i_rd_qid,
    input  qid_t       i_rd_credit_qid,
    output qcnt_t      o_rd_charge,
    output credit_t    o_rd_credit,
    input  logic       i_occ_valid,
    input  qid_t       i_occ_qid,
    output cell_cnt_t  o_occ_charge,
    output cell_cnt_t  o_occ_credit,
    output dram_cnt_t  o_occ_dram,
    input  logic       i_chg_valid,
    input  qid_t       i_chg_qid,
    input  qcnt_t      i_chg_value,
    input  logic       i_op_valid,
    input  credit_op_t i_op,
    input  logic       i_op_grant,
    output logic       o_op_apply,
    output dram_cnt_t  o_op_dram_old,
    output logic       o_rsv_occ_valid,
    output qid_t       o_rsv_occ_qid,
    output cell_cnt_t  o_rsv_occ_cells
);

  localparam int unsigned QID_CNT_W = QID_W + 1;

  // clear of the per-queue rams after reset
  logic [QID_CNT_W-1:0] init_count_r;
  logic [QID_CNT_W-1:0] init_count_nxt;
  logic init_done_r;
  logic init_done_nxt;
  qid_t init_qid;

  // credit read-modify-write
  logic op_valid_r;
  credit_op_t op_r;
  credit_t credit_rd;
  credit_t credit_base;
  credit_t credit_new;
  cell_cnt_t onchip_released;
  cell_cnt_t onchip_reserved;
  dram_cnt_t dram_added;
  dram_cnt_t dram_removed;
  logic last_valid_r;
  qid_t last_qid_r;
  credit_t last_value_r;

  // occupancy after a granted reservation
  cell_cnt_t rsv_charge_rd;
  cell_cnt_t rsv_charge;
  logic chg_last_valid_r;
  qid_t chg_last_qid_r;
  cell_cnt_t chg_last_onchip_r;
  logic rsv_valid_r;
  qid_t rsv_qid_r;
  cell_cnt_t rsv_charge_r;
  cell_cnt_t rsv_credit_r;
  logic rsv_occ_valid_r;
  qid_t rsv_occ_qid_r;
  cell_cnt_t rsv_occ_cells_r;

  // ram write ports
  logic chg_we;
  qid_t chg_waddr;
  qcnt_t chg_wdata;
  logic credit_we;
  qid_t credit_waddr;
  credit_t credit_wdata;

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

  // credit pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r   <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      op_valid_r   <= i_op_valid;
      last_valid_r <= op_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      op_r <= i_op;
    end
    if (op_valid_r) begin
      last_qid_r   <= op_r.qid;
      last_value_r <= credit_new;
    end
  end

  // the previous change wrote this queue while it was being read
  assign credit_base = (last_valid_r && last_qid_r == op_r.qid) ? last_value_r : credit_rd;

  // both sums are formed and the grant only selects, so the compare stays off the adder
  assign onchip_released = credit_base.onchip + op_r.cells;
  assign onchip_reserved = credit_base.onchip - op_r.cells;
  assign dram_added = credit_base.dram + DRAM_CNT_W'(op_r.dram_cells);
  assign dram_removed = credit_base.dram - DRAM_CNT_W'(op_r.dram_cells);

  always_comb begin
    credit_new = credit_base;
    if (!op_r.reserve) begin
      credit_new.onchip = onchip_released;
    end else if (i_op_grant) begin
      credit_new.onchip = onchip_reserved;
    end
    credit_new.min = credit_base.min + op_r.min_cells;
    if (op_r.dram_clear) begin
      credit_new.dram = '0;
    end else if (op_r.dram_sub) begin
      credit_new.dram = dram_removed;
    end else begin
      credit_new.dram = dram_added;
    end
  end

  assign o_op_apply = op_valid_r;
  assign o_op_dram_old = credit_base.dram;

  // The charge copy was read with the credit, so the charge writes of the read cycle and of
  // this cycle are taken from the write port instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chg_last_valid_r <= 1'b0;
    end else begin
      chg_last_valid_r <= init_done_r && i_chg_valid;
    end
    chg_last_qid_r <= i_chg_qid;
    chg_last_onchip_r <= i_chg_value.onchip;
  end

  always_comb begin
    if (i_chg_valid && i_chg_qid == op_r.qid) begin
      rsv_charge = i_chg_value.onchip;
    end else if (chg_last_valid_r && chg_last_qid_r == op_r.qid) begin
      rsv_charge = chg_last_onchip_r;
    end else begin
      rsv_charge = rsv_charge_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_valid_r <= 1'b0;
      rsv_occ_valid_r <= 1'b0;
    end else begin
      rsv_valid_r <= op_valid_r && op_r.reserve && i_op_grant;
      rsv_occ_valid_r <= rsv_valid_r;
    end
    if (op_valid_r) begin
      rsv_qid_r <= op_r.qid;
      rsv_charge_r <= rsv_charge;
      rsv_credit_r <= credit_new.onchip;
    end
    if (rsv_valid_r) begin
      rsv_occ_qid_r   <= rsv_qid_r;
      rsv_occ_cells_r <= rsv_charge_r - rsv_credit_r;
    end
  end

  assign o_rsv_occ_valid = rsv_occ_valid_r;
  assign o_rsv_occ_qid = rsv_occ_qid_r;
  assign o_rsv_occ_cells = rsv_occ_cells_r;

  // write ports
  assign chg_we = init_done_r ? i_chg_valid : 1'b1;
  assign chg_waddr = init_done_r ? i_chg_qid : init_qid;
  assign chg_wdata = init_done_r ? i_chg_value : '0;
  assign credit_we = init_done_r ? op_valid_r : 1'b1;
  assign credit_waddr = init_done_r ? op_r.qid : init_qid;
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
      .WIDTH(CREDIT_WORD_W)
  ) u_credit (
      .i_clk  (i_clk),
      .i_re   (i_op_valid),
      .i_raddr(i_op.qid),
      .o_rdata(credit_rd),
      .i_we   (credit_we),
      .i_waddr(credit_waddr),
      .i_wdata(credit_wdata)
  );

  // copy of the credits for the decision read port
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CREDIT_WORD_W)
  ) u_credit_copy (
      .i_clk  (i_clk),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_credit_qid),
      .o_rdata(o_rd_credit),
      .i_we   (credit_we),
      .i_waddr(credit_waddr),
      .i_wdata(credit_wdata)
  );

  // copy for the occupancy after a reservation
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CELL_CNT_W)
  ) u_charge_rsv (
      .i_clk  (i_clk),
      .i_re   (i_op_valid && i_op.reserve),
      .i_raddr(i_op.qid),
      .o_rdata(rsv_charge_rd),
      .i_we   (chg_we),
      .i_waddr(chg_waddr),
      .i_wdata(chg_wdata.onchip)
  );

  // copies for the occupancy port, which must not take a decision slot
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CELL_CNT_W)
  ) u_charge_occ (
      .i_clk  (i_clk),
      .i_re   (i_occ_valid),
      .i_raddr(i_occ_qid),
      .o_rdata(o_occ_charge),
      .i_we   (chg_we),
      .i_waddr(chg_waddr),
      .i_wdata(chg_wdata.onchip)
  );

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(CELL_CNT_W + DRAM_CNT_W)
  ) u_credit_occ (
      .i_clk  (i_clk),
      .i_re   (i_occ_valid),
      .i_raddr(i_occ_qid),
      .o_rdata({o_occ_dram, o_occ_credit}),
      .i_we   (credit_we),
      .i_waddr(credit_waddr),
      .i_wdata({credit_wdata.dram, credit_wdata.onchip})
  );

`ifndef SYNTHESIS
  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> !i_rd_valid && !i_occ_valid && !i_chg_valid && !i_op_valid)
  else $error("sht_admit_qcnt: counter access before the rams are cleared");
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_init_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $rose(
      init_done_r
  ) |-> $past(
      init_count_r, 1
  ) == QID_CNT_W'(NUM_QUEUES));
  a_change_applied_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_op_valid |=> credit_we);
  // charge words as written, to check the copy read with a reservation and its bypass
  cell_cnt_t charge_shadow[NUM_QUEUES];

  always_ff @(posedge i_clk) begin
    if (chg_we) begin
      charge_shadow[chg_waddr] <= chg_wdata.onchip;
    end
  end

  a_reserved_charge_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_valid_r |-> rsv_charge_r == charge_shadow[rsv_qid_r])
  else $error("sht_admit_qcnt: queue %0d stale charge with a reservation", rsv_qid_r);
  a_reserved_occupancy_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_valid_r |-> CELL_CNT_W'(rsv_charge_r - rsv_credit_r) <= CELL_CNT_W'(NUM_CELLS))
  else $error("sht_admit_qcnt: queue %0d occupancy out of range after a reservation", rsv_qid_r);
  a_dram_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid_r && op_r.dram_sub && !op_r.dram_clear |-> credit_base.dram >= DRAM_CNT_W'(op_r.dram_cells))
  else $error("sht_admit_qcnt: queue %0d dram count below zero", op_r.qid);
`endif

endmodule
