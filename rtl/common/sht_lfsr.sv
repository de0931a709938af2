module sht_lfsr #(
    parameter logic [15:0] SEED = 16'hACE1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_advance,
    output logic [15:0] o_value
);

  // x^16 + x^14 + x^13 + x^11 + 1, shifting right
  logic [15:0] state_r;
  logic [15:0] state_nxt;
  logic feedback;

  assign feedback  = state_r[0] ^ state_r[2] ^ state_r[3] ^ state_r[5];
  assign state_nxt = {feedback, state_r[15:1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEED;
    end else if (i_advance) begin
      state_r <= state_nxt;
    end
  end

  assign o_value = state_r;

`ifndef SYNTHESIS
  a_never_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);
`endif

endmodule
