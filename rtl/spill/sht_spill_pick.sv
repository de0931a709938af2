module sht_spill_pick
  import sht_pkg::*;
  import sht_spill_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [NUM_QUEUES-1:0] i_want,
    output logic                  o_valid,
    output qid_t                  o_qid,
    input  logic                  i_take
);

  localparam int unsigned GW = $clog2(NUM_GROUPS);
  localparam int unsigned BW = $clog2(GROUP_BITS);

  // one group of 32 queues per cycle, round robin from the last queue taken
  logic [GW-1:0] group_r;
  logic [BW-1:0] first_r;
  logic [GROUP_BITS-1:0] word;
  logic hit;
  logic [BW-1:0] bit_index;

  assign word = i_want[group_r*GROUP_BITS+:GROUP_BITS] & ~((GROUP_BITS'(1) << first_r) - 1'b1);

  always_comb begin
    hit = 1'b0;
    bit_index = '0;
    for (int i = GROUP_BITS - 1; i >= 0; i--) begin
      if (word[i]) begin
        hit = 1'b1;
        bit_index = BW'(i);
      end
    end
  end

  assign o_valid = hit;
  assign o_qid   = {group_r, bit_index};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      first_r <= '0;
    end else if (!hit || (i_take && (bit_index == BW'(GROUP_BITS - 1)))) begin
      group_r <= group_r + 1'b1;
      first_r <= '0;
    end else if (i_take) begin
      first_r <= bit_index + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);
`endif

endmodule
