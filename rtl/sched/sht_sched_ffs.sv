module sht_sched_ffs #(
    parameter  int unsigned QUEUE_COUNT = sht_pkg::NUM_QUEUES,
    localparam int unsigned QUEUE_W     = $clog2(QUEUE_COUNT)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [    QUEUE_W-1:0] i_last,
    input  logic [QUEUE_COUNT-1:0] i_candidate,
    output logic                   o_valid,
    output logic                   o_found,
    output logic [    QUEUE_W-1:0] o_qid
);

  localparam int unsigned BLOCK_SIZE = 32;
  localparam int unsigned BLOCKS = QUEUE_COUNT / BLOCK_SIZE;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS);
  localparam int unsigned MEMBER_W = $clog2(BLOCK_SIZE);

  function automatic logic [MEMBER_W-1:0] first_member(logic [BLOCK_SIZE-1:0] bits);
    logic [MEMBER_W-1:0] index;
    index = '0;
    for (int i = 0; i < BLOCK_SIZE; i++) begin
      if (bits[i] && (bits & BLOCK_SIZE'((64'd1 << i) - 1)) == '0) begin
        index = index | MEMBER_W'(i);
      end
    end
    return index;
  endfunction

  // Lowest set bit as one-hot. Each bit reduces the bits below it on its own, so the select is a
  // tree rather than a chain through all blocks.
  function automatic logic [BLOCKS-1:0] first_block(logic [BLOCKS-1:0] bits);
    logic [BLOCKS-1:0] first;
    for (int i = 0; i < BLOCKS; i++) begin
      first[i] = bits[i] && ((bits & BLOCKS'((64'd1 << i) - 1)) == '0);
    end
    return first;
  endfunction

  function automatic logic [QUEUE_W-1:0] pick(logic [BLOCKS-1:0] first,
                                              logic [MEMBER_W-1:0] member[BLOCKS]);
    logic [QUEUE_W-1:0] qid;
    qid = '0;
    for (int i = 0; i < BLOCKS; i++) begin
      qid = qid | ({QUEUE_W{first[i]}} & {BLOCK_W'(i), member[i]});
    end
    return qid;
  endfunction

  logic [BLOCKS-1:0] upper_any;
  logic [BLOCKS-1:0] all_any;
  logic [MEMBER_W-1:0] upper_member[BLOCKS];
  logic [MEMBER_W-1:0] all_member[BLOCKS];
  logic valid_r;
  logic [BLOCKS-1:0] upper_any_r;
  logic [BLOCKS-1:0] all_any_r;
  logic upper_found_r;
  logic all_found_r;
  logic [MEMBER_W-1:0] upper_member_r[BLOCKS];
  logic [MEMBER_W-1:0] all_member_r[BLOCKS];
  logic [BLOCKS-1:0] upper_block;
  logic [BLOCKS-1:0] all_block;

  // stage 1: per block of 32, any candidate and the first one, above the last queue and overall
  always_comb begin
    for (int g = 0; g < BLOCKS; g++) begin
      logic [BLOCK_SIZE-1:0] block;
      logic [BLOCK_SIZE-1:0] upper;
      block = i_candidate[g*BLOCK_SIZE+:BLOCK_SIZE];
      for (int b = 0; b < BLOCK_SIZE; b++) begin
        upper[b] = block[b] && ((BLOCK_W'(g) > i_last[QUEUE_W-1:MEMBER_W])
            || (BLOCK_W'(g) == i_last[QUEUE_W-1:MEMBER_W] && MEMBER_W'(b) > i_last[MEMBER_W-1:0]));
      end
      upper_any[g] = |upper;
      all_any[g] = |block;
      upper_member[g] = first_member(upper);
      all_member[g] = first_member(block);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    upper_any_r <= upper_any;
    all_any_r <= all_any;
    upper_found_r <= |upper_any;
    all_found_r <= |all_any;
    upper_member_r <= upper_member;
    all_member_r <= all_member;
  end

  // Stage 2: first block above the last queue, else wrap to the first block. Whether any block
  // has a candidate is registered in stage 1, so the selects below start at a flop.
  always_comb begin
    upper_block = first_block(upper_any_r);
    all_block = first_block(all_any_r);
    o_found = all_found_r;
    if (upper_found_r) begin
      o_qid = pick(upper_block, upper_member_r);
    end else begin
      o_qid = pick(all_block, all_member_r);
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  a_upper_within_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (upper_any_r & ~all_any_r) == '0)
  else $error("sht_sched_ffs: block above the last queue without a candidate");

  a_found_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upper_found_r == |upper_any_r && all_found_r == |all_any_r)
  else $error("sht_sched_ffs: found flags differ from their blocks");

  logic [QUEUE_COUNT-1:0] candidate_r;

  always_ff @(posedge i_clk) begin
    candidate_r <= i_candidate;
  end

  a_found_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_found |-> candidate_r[o_qid])
  else $error("sht_sched_ffs: picked queue %0d was not a candidate", o_qid);
`endif

endmodule
