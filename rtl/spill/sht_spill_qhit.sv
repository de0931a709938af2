module sht_spill_qhit
  import sht_pkg::*;
  import sht_spill_pkg::*;
#(
    parameter int unsigned DATA_W = 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  qid_t                              i_qid,
    input  logic [    DATA_W-1:0]             i_data,
    output logic [NUM_QUEUES-1:0]             o_hit,
    output logic [NUM_GROUPS-1:0][DATA_W-1:0] o_data
);

  localparam int unsigned BW = $clog2(GROUP_BITS);
  localparam int unsigned GW = QID_W - BW;

  // The queue number is held as two one-hot words, one for the group and one for the
  // bit in the group, so an input bit only loads a small decoder and every output is
  // one two-input gate. The data copies still load only with their own group.
  logic [NUM_GROUPS-1:0] group_hit;
  logic [NUM_GROUPS-1:0] group_r;
  logic [GROUP_BITS-1:0] bit_hot_r;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_hit[g] = i_valid && (i_qid[QID_W-1:BW] == GW'(g));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
    end else begin
      group_r <= group_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < GROUP_BITS; b++) begin
      bit_hot_r[b] <= i_qid[BW-1:0] == BW'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_hit[g]) begin
        o_data[g] <= i_data;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int b = 0; b < GROUP_BITS; b++) begin
        o_hit[g*GROUP_BITS+b] = group_r[g] && bit_hot_r[b];
      end
    end
  end

`ifndef SYNTHESIS
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_hit))
  else $error("sht_spill_qhit: more than one queue decoded");
`endif

endmodule
