module row61_view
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
    output logic       o_op_apply_d,
    output dram_cnt_t  o_op_dram_old,
    output logic       o_rsv_occ_valid,
    output qid_t       o_rsv_occ_qid,
    output cell_cnt_t  o_rsv_occ_cells
);

  logic op_apply;

  // the apply flag is compared a cycle late, so the op registers stay inside one partition
  always_ff @(posedge i_clk) begin
    o_op_apply_d <= op_apply;
  end

  sht_admit_qcnt u_qcnt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (o_init_done),
      .i_rd_valid     (i_rd_valid),
      .i_rd_qid       (i_rd_qid),
      .i_rd_credit_qid(i_rd_credit_qid),
      .o_rd_charge    (o_rd_charge),
      .o_rd_credit    (o_rd_credit),
      .i_occ_valid    (i_occ_valid),
      .i_occ_qid      (i_occ_qid),
      .o_occ_charge   (o_occ_charge),
      .o_occ_credit   (o_occ_credit),
      .o_occ_dram     (o_occ_dram),
      .i_chg_valid    (i_chg_valid),
      .i_chg_qid      (i_chg_qid),
      .i_chg_value    (i_chg_value),
      .i_op_valid     (i_op_valid),
      .i_op           (i_op),
      .i_op_grant     (i_op_grant),
      .o_op_apply     (op_apply),
      .o_op_dram_old  (o_op_dram_old),
      .o_rsv_occ_valid(o_rsv_occ_valid),
      .o_rsv_occ_qid  (o_rsv_occ_qid),
      .o_rsv_occ_cells(o_rsv_occ_cells)
  );

endmodule
