module sht_spill_exit
  import sht_pkg::*;
  import sht_spill_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_spill_en,
    input logic [NUM_QUEUES-1:0] i_cand,

    output logic  o_qcfg_rd_valid,
    output qid_t  o_qcfg_rd_qid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  qcfg_t i_qcfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      o_occ_rd_valid,
    output qid_t      o_occ_rd_qid,
    input  logic      i_occ_rd_ready,
    input  logic      i_occ_resp_valid,
    input  cell_cnt_t i_occ_onchip,
    input  cell_cnt_t i_occ_dram,

    output logic o_close_valid,
    output qid_t o_close_qid
);

  typedef enum logic [1:0] {
    X_IDLE,
    X_READ,
    X_WAIT
  } state_e;

  state_e state_r;
  qid_t qid_r;
  qid_t occ_qid_r;
  qid_t cfg_qid_r;
  logic pick_valid;
  qid_t pick_qid;
  logic take;
  logic qcfg_fire_r;
  logic q_spill_en_r;
  logic glb_spill_en_r;
  logic [15:0] spill_exit_r;
  logic [CELL_CNT_W:0] occupancy;

  sht_spill_pick u_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_want(i_cand),
      .i_enable(1'b1),
      .o_valid(pick_valid),
      .o_qid(pick_qid),
      .o_kind(),
      .i_take(take)
  );

  assign take = (state_r == X_IDLE) && pick_valid;
  assign o_occ_rd_valid = state_r == X_READ;
  assign o_occ_rd_qid = occ_qid_r;
  assign o_qcfg_rd_valid = (state_r == X_READ) && i_occ_rd_ready;
  assign o_qcfg_rd_qid = cfg_qid_r;
  assign occupancy = {1'b0, i_occ_onchip} + {1'b0, i_occ_dram};

  // a queue that closed while its read was in flight is filtered by the top
  assign o_close_valid = (state_r == X_WAIT) && i_occ_resp_valid
      && (!glb_spill_en_r || !q_spill_en_r || (occupancy < (CELL_CNT_W + 1)'(spill_exit_r)));
  assign o_close_qid = qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= X_IDLE;
      qcfg_fire_r <= 1'b0;
    end else begin
      qcfg_fire_r <= o_qcfg_rd_valid;
      case (state_r)
        X_IDLE:  if (take) state_r <= X_READ;
        X_READ:  if (i_occ_rd_ready) state_r <= X_WAIT;
        X_WAIT:  if (i_occ_resp_valid) state_r <= X_IDLE;
        default: state_r <= X_IDLE;
      endcase
    end
  end

  // The two reads drive many ram pins, so each has its own copy of the queue number,
  // away from the close decode. The copies load on different conditions, which keeps
  // synthesis from joining them, and each holds the taken queue from X_READ on.
  always_ff @(posedge i_clk) begin
    if (take) begin
      qid_r <= pick_qid;
    end
    if (state_r == X_IDLE) begin
      occ_qid_r <= pick_qid;
    end
    if (state_r != X_READ) begin
      cfg_qid_r <= pick_qid;
    end
    // global and queue fields from the cycle of the table read, so a commit never splits them
    if (o_qcfg_rd_valid) begin
      glb_spill_en_r <= i_spill_en;
    end
    if (qcfg_fire_r) begin
      q_spill_en_r <= i_qcfg.spill_en;
      spill_exit_r <= i_qcfg.spill_exit;
    end
  end

`ifndef SYNTHESIS
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_occ_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_occ_rd_valid && !i_occ_rd_ready) |=> o_occ_rd_valid && $stable(
      o_occ_rd_qid
  ));
  a_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != X_IDLE) |-> (occ_qid_r == qid_r) && ((state_r != X_READ) || (cfg_qid_r == qid_r)));
  a_occ_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_occ_resp_valid |-> (state_r == X_WAIT) && !qcfg_fire_r)
  else $error("sht_spill_exit: occupancy answer out of turn");
`endif

endmodule
