module sht_dram_arb_ffs
  import sht_pkg::*;
#(
    parameter int unsigned TAG_W = 3
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [     TAG_W-1:0] i_tag,
    input  qid_t                  i_last,
    input  logic [NUM_QUEUES-1:0] i_bits,
    output logic                  o_valid,
    output logic [     TAG_W-1:0] o_tag,
    output logic                  o_found,
    output qid_t                  o_qid
);

  localparam int unsigned GROUP_SIZE = 32;
  localparam int unsigned GROUPS = NUM_QUEUES / GROUP_SIZE;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);

  function automatic logic [MEMBER_W-1:0] lowest_member(logic [GROUP_SIZE-1:0] bits);
    logic [MEMBER_W-1:0] index;
    index = '0;
    for (int i = GROUP_SIZE - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = MEMBER_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [GROUP_IDX_W-1:0] lowest_group(logic [GROUPS-1:0] bits);
    logic [GROUP_IDX_W-1:0] index;
    index = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = GROUP_IDX_W'(i);
      end
    end
    return index;
  endfunction

  logic [GROUPS-1:0] after_any;
  logic [GROUPS-1:0] any_set;
  logic [GROUPS-1:0][MEMBER_W-1:0] after_first;
  logic [GROUPS-1:0][MEMBER_W-1:0] any_first;
  logic stage_valid_r;
  logic [TAG_W-1:0] stage_tag_r;
  logic [GROUPS-1:0] after_any_r;
  logic [GROUPS-1:0] any_set_r;
  logic [GROUPS-1:0][MEMBER_W-1:0] after_first_r;
  logic [GROUPS-1:0][MEMBER_W-1:0] any_first_r;
  logic [GROUP_IDX_W-1:0] after_group;
  logic [GROUP_IDX_W-1:0] any_group;
  logic found;
  qid_t qid;
  logic out_valid_r;
  logic [TAG_W-1:0] out_tag_r;
  logic out_found_r;
  qid_t out_qid_r;

  // per group of 32: first bit after the last queue, and first bit overall
  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      logic [GROUP_SIZE-1:0] group_bits;
      logic [GROUP_SIZE-1:0] after_bits;
      group_bits = i_bits[g*GROUP_SIZE+:GROUP_SIZE];
      for (int b = 0; b < int'(GROUP_SIZE); b++) begin
        after_bits[b] = group_bits[b] &&
            ((GROUP_IDX_W'(g) > i_last[QID_W-1:MEMBER_W]) ||
             (GROUP_IDX_W'(g) == i_last[QID_W-1:MEMBER_W] && MEMBER_W'(b) > i_last[MEMBER_W-1:0]));
      end
      after_any[g] = |after_bits;
      any_set[g] = |group_bits;
      after_first[g] = lowest_member(after_bits);
      any_first[g] = lowest_member(group_bits);
    end
  end

  always_ff @(posedge i_clk) begin
    after_any_r <= after_any;
    any_set_r <= any_set;
    after_first_r <= after_first;
    any_first_r <= any_first;
    stage_tag_r <= i_tag;
  end

  // first group after the last queue, else wrap to the first group
  always_comb begin
    after_group = lowest_group(after_any_r);
    any_group = lowest_group(any_set_r);
    found = |any_set_r;
    if (|after_any_r) begin
      qid = {after_group, after_first_r[after_group]};
    end else begin
      qid = {any_group, any_first_r[any_group]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      out_valid_r   <= 1'b0;
    end else begin
      stage_valid_r <= i_valid;
      out_valid_r   <= stage_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_tag_r   <= stage_tag_r;
    out_found_r <= found;
    out_qid_r   <= qid;
  end

  assign o_valid = out_valid_r;
  assign o_tag   = out_tag_r;
  assign o_found = out_found_r;
  assign o_qid   = out_qid_r;

`ifndef SYNTHESIS
  logic [NUM_QUEUES-1:0] bits_r;
  logic [NUM_QUEUES-1:0] bits_rr;

  always_ff @(posedge i_clk) begin
    bits_r  <= i_bits;
    bits_rr <= bits_r;
  end

  a_after_within_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (after_any_r & ~any_set_r) == '0);
  a_found_is_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_found |-> bits_rr[o_qid])
  else $error("sht_dram_arb_ffs: queue %0d found without its bit", o_qid);
`endif

endmodule
