module sht_stats_count
  import sht_pkg::*;
#(
    parameter  int unsigned HALVES  = 1,
    parameter  int unsigned STEP_W  = 1,
    localparam int unsigned HALF_W  = 32,
    localparam int unsigned VALUE_W = HALVES * HALF_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // clear after reset, one entry per cycle
    input logic i_clear,
    input qid_t i_clear_qid,

    input  logic              i_valid,
    input  qid_t              i_qid,
    input  logic [STEP_W-1:0] i_step,
    output logic              o_wrap,

    // register read, one cycle
    input  logic               i_rd_valid,
    input  qid_t               i_rd_qid,
    output logic [VALUE_W-1:0] o_rd_value
);

  logic [VALUE_W-1:0] ram_rdata;

  // stage b: low half
  logic b_valid_r;
  qid_t b_qid_r;
  logic [STEP_W-1:0] b_step_r;
  logic b_from_c_r;
  logic b_from_w_r;
  logic b_from_h1_r;
  logic [HALF_W-1:0] b_lo_old;
  logic [HALF_W:0] b_lo_sum;

  // stage c: high half
  logic c_valid_r;
  qid_t c_qid_r;
  logic [HALF_W-1:0] c_lo_r;
  logic c_carry_r;
  logic c_wrap;
  logic [VALUE_W-1:0] c_value;

  // stage w: ram write, then the history kept for forwarding
  logic w_valid_r;
  qid_t w_qid_r;
  logic [VALUE_W-1:0] w_value_r;
  logic w_wrap_r;
  logic [VALUE_W-1:0] h1_value_r;

  logic ram_we;
  qid_t ram_waddr;
  logic [VALUE_W-1:0] ram_wdata;

  // same-queue matches for the low half, youngest first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_valid;
    end
    if (i_valid) begin
      b_qid_r <= i_qid;
      b_step_r <= i_step;
      b_from_c_r <= b_valid_r && b_qid_r == i_qid;
      b_from_w_r <= c_valid_r && c_qid_r == i_qid;
      b_from_h1_r <= w_valid_r && w_qid_r == i_qid;
    end
  end

  always_comb begin
    if (b_from_c_r) begin
      b_lo_old = c_lo_r;
    end else if (b_from_w_r) begin
      b_lo_old = w_value_r[HALF_W-1:0];
    end else if (b_from_h1_r) begin
      b_lo_old = h1_value_r[HALF_W-1:0];
    end else begin
      b_lo_old = ram_rdata[HALF_W-1:0];
    end
  end

  assign b_lo_sum = {1'b0, b_lo_old} + (HALF_W + 1)'(b_step_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
    if (b_valid_r) begin
      c_qid_r   <= b_qid_r;
      c_lo_r    <= b_lo_sum[HALF_W-1:0];
      c_carry_r <= b_lo_sum[HALF_W];
    end
  end

  if (HALVES == 2) begin : g_wide
    logic [HALF_W-1:0] c_hi_ram_r;
    logic c_from_w_r;
    logic c_from_h1_r;
    logic c_from_h2_r;
    logic [HALF_W-1:0] c_hi_old;
    logic [HALF_W:0] c_hi_sum;
    logic [HALF_W-1:0] h2_hi_r;

    // the high half is one stage behind, so the low-half matches shift one place
    always_ff @(posedge i_clk) begin
      if (b_valid_r) begin
        c_hi_ram_r  <= ram_rdata[VALUE_W-1:HALF_W];
        c_from_w_r  <= b_from_c_r;
        c_from_h1_r <= b_from_w_r;
        c_from_h2_r <= b_from_h1_r;
      end
      h2_hi_r <= h1_value_r[VALUE_W-1:HALF_W];
    end

    always_comb begin
      if (c_from_w_r) begin
        c_hi_old = w_value_r[VALUE_W-1:HALF_W];
      end else if (c_from_h1_r) begin
        c_hi_old = h1_value_r[VALUE_W-1:HALF_W];
      end else if (c_from_h2_r) begin
        c_hi_old = h2_hi_r;
      end else begin
        c_hi_old = c_hi_ram_r;
      end
    end

    assign c_hi_sum = {1'b0, c_hi_old} + (HALF_W + 1)'(c_carry_r);
    assign c_value  = {c_hi_sum[HALF_W-1:0], c_lo_r};
    assign c_wrap   = c_hi_sum[HALF_W];
  end else begin : g_narrow
    assign c_value = c_lo_r;
    assign c_wrap  = c_carry_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else begin
      w_valid_r <= c_valid_r;
    end
    if (c_valid_r) begin
      w_qid_r   <= c_qid_r;
      w_value_r <= c_value;
      w_wrap_r  <= c_wrap;
    end
    h1_value_r <= w_value_r;
  end

  assign o_wrap = w_valid_r && w_wrap_r;

  // one write port for the clear and the updates
  assign ram_we = i_clear || w_valid_r;
  assign ram_waddr = i_clear ? i_clear_qid : w_qid_r;
  assign ram_wdata = i_clear ? '0 : w_value_r;

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(VALUE_W)
  ) u_count (
      .i_clk  (i_clk),
      .i_re   (i_valid),
      .i_raddr(i_qid),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // copy for the register reads, so they never take an update slot
  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(VALUE_W)
  ) u_read_copy (
      .i_clk  (i_clk),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_qid),
      .o_rdata(o_rd_value),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

`ifndef SYNTHESIS
  a_no_update_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_valid && !w_valid_r)
  else $error("sht_stats_count: update while the counters are cleared");
  a_step_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_step != '0)
  else $error("sht_stats_count: update with a zero step");
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_write_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_valid |-> ##3 ram_we);
`endif

endmodule
