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

  // The group is decoded before the register and every group keeps its own copy of
  // the low queue bits and the data, so no net fans out to more than one group. A copy
  // loads only with its group, which also keeps synthesis from joining the copies.
  logic [NUM_GROUPS-1:0] group_hit;
  logic [NUM_GROUPS-1:0] group_r;
  logic [NUM_GROUPS-1:0][BW-1:0] low_r;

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
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (group_hit[g]) begin
        low_r[g]  <= i_qid[BW-1:0];
        o_data[g] <= i_data;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int b = 0; b < GROUP_BITS; b++) begin
        o_hit[g*GROUP_BITS+b] = group_r[g] && (low_r[g] == BW'(b));
      end
    end
  end

endmodule
