module row76_view
  import sht_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_spill_en,
    input  logic [NUM_QUEUES-1:0] i_cand,
    output logic                  o_qcfg_rd_valid,
    output qid_t                  o_qcfg_rd_qid,
    input  qcfg_t                 i_qcfg,
    output logic                  o_occ_rd_valid,
    output qid_t                  o_occ_rd_qid,
    input  logic                  i_occ_rd_ready,
    input  cell_cnt_t             i_occ_onchip,
    input  cell_cnt_t             i_occ_dram,
    output logic                  o_close_valid,
    output qid_t                  o_close_qid
);

  // The admission unit answers an occupancy read two cycles after taking it. The scan takes the
  // occupancy read in the cycle of its configuration read, so that read times the answer.
  logic taken_r;
  logic answer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r  <= 1'b0;
      answer_r <= 1'b0;
    end else begin
      taken_r  <= o_qcfg_rd_valid;
      answer_r <= taken_r;
    end
  end

  sht_spill_exit u_exit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_spill_en      (i_spill_en),
      .i_cand          (i_cand),
      .o_qcfg_rd_valid (o_qcfg_rd_valid),
      .o_qcfg_rd_qid   (o_qcfg_rd_qid),
      .i_qcfg          (i_qcfg),
      .o_occ_rd_valid  (o_occ_rd_valid),
      .o_occ_rd_qid    (o_occ_rd_qid),
      .i_occ_rd_ready  (i_occ_rd_ready),
      .i_occ_resp_valid(answer_r),
      .i_occ_onchip    (i_occ_onchip),
      .i_occ_dram      (i_occ_dram),
      .o_close_valid   (o_close_valid),
      .o_close_qid     (o_close_qid)
  );

endmodule
