module row73_view #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    parameter int unsigned NUM_RD = 2,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_cleared,
    input  logic              i_commit,
    output logic              o_busy,
    input  logic              i_op_prep,
    input  logic              i_op_valid,
    input  logic              i_op_write,
    input  logic [    AW-1:0] i_op_index,
    input  logic [ WIDTH-1:0] i_op_wdata,
    input  logic [ WIDTH-1:0] i_op_wmask,
    output logic              o_op_done,
    output logic [ WIDTH-1:0] o_op_rdata,
    output logic              o_shadow_we,
    output logic [    AW-1:0] o_shadow_index,
    output logic [ WIDTH-1:0] o_shadow_wdata,
    input  logic [NUM_RD-1:0] i_rd_valid,
    input  logic [    AW-1:0] i_rd_index[NUM_RD],
    output logic [ WIDTH-1:0] o_seen    [NUM_RD]
);

  logic [NUM_RD-1:0] read_r;
  logic [WIDTH-1:0] rd_data[NUM_RD];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= i_rd_valid;
    end
  end

  sht_regs_table #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .NUM_RD(NUM_RD)
  ) u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_cleared     (o_cleared),
      .i_commit      (i_commit),
      .o_busy        (o_busy),
      .i_op_prep     (i_op_prep),
      .i_op_valid    (i_op_valid),
      .i_op_write    (i_op_write),
      .i_op_index    (i_op_index),
      .i_op_wdata    (i_op_wdata),
      .i_op_wmask    (i_op_wmask),
      .o_op_done     (o_op_done),
      .o_op_rdata    (o_op_rdata),
      .o_shadow_we   (o_shadow_we),
      .o_shadow_index(o_shadow_index),
      .o_shadow_wdata(o_shadow_wdata),
      .i_rd_valid    (i_rd_valid),
      .i_rd_index    (i_rd_index),
      .o_rd_data     (rd_data)
  );

  // a read port's word is compared only in the cycle after a read of that port
  for (genvar r = 0; r < NUM_RD; r++) begin : g_seen
    assign o_seen[r] = read_r[r] ? rd_data[r] : '0;
  end

endmodule
