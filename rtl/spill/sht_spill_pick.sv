module sht_spill_pick
  import sht_pkg::*;
  import sht_spill_pkg::*;
#(
    parameter int unsigned KINDS = 1,
    localparam int unsigned KW = (KINDS > 1) ? $clog2(KINDS) : 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [KINDS-1:0][NUM_QUEUES-1:0] i_want,
    input  logic [KINDS-1:0]                 i_enable,
    output logic                             o_valid,
    output qid_t                             o_qid,
    output logic [   KW-1:0]                 o_kind,
    input  logic                             i_take
);

  localparam int unsigned GW = $clog2(NUM_GROUPS);
  localparam int unsigned BW = $clog2(GROUP_BITS);

  // one group of 32 queues is read per cycle and searched in the next, round robin
  // from the last queue taken; a bit that clears in between is taken once more only
  // where the caller allows it
  logic [GW-1:0] group_r;
  logic [BW-1:0] first_r;
  logic [KINDS-1:0][GROUP_BITS-1:0] slice_r;
  logic slice_ok_r;
  logic [KINDS-1:0][GROUP_BITS-1:0] slice;
  logic [GROUP_BITS-1:0] word;
  logic hit;
  logic [BW-1:0] bit_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_ok_r <= 1'b0;
    end else begin
      slice_ok_r <= !(!hit && slice_ok_r) && !(i_take && (bit_index == BW'(GROUP_BITS - 1)));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < KINDS; k++) begin
      slice_r[k] <= i_want[k][group_r*GROUP_BITS+:GROUP_BITS];
    end
  end

  always_comb begin
    word = '0;
    for (int k = 0; k < KINDS; k++) begin
      slice[k] = i_enable[k] ? slice_r[k] : '0;
      word = word | slice[k];
    end
    word = word & ~((GROUP_BITS'(1) << first_r) - 1'b1);
  end

  always_comb begin
    hit = 1'b0;
    bit_index = '0;
    for (int i = GROUP_BITS - 1; i >= 0; i--) begin
      if (word[i]) begin
        hit = slice_ok_r;
        bit_index = BW'(i);
      end
    end
  end

  // the lowest kind wins at the chosen queue
  always_comb begin
    o_kind = '0;
    for (int k = KINDS - 1; k >= 0; k--) begin
      if (slice[k][bit_index]) begin
        o_kind = KW'(k);
      end
    end
  end

  assign o_valid = hit;
  assign o_qid   = {group_r, bit_index};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      first_r <= '0;
    end else if ((slice_ok_r && !hit) || (i_take && (bit_index == BW'(GROUP_BITS - 1)))) begin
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
