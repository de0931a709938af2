module sht_cellbuf_pick
  import sht_pkg::bank_t, sht_pkg::row_t;
  import sht_cellbuf_pkg::*;
#(
    parameter int unsigned NUM_BANKS = sht_pkg::NUM_BANKS,
    localparam int unsigned BW = $clog2(NUM_BANKS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic  [NUM_BANKS-1:0] i_eligible,
    input  logic  [NUM_BANKS-1:0] i_has_free,
    output logic  [NUM_CANDS-1:0] o_cand_valid,
    output bank_t                 o_cand_bank  [NUM_CANDS],
    output logic  [NUM_BANKS-1:0] o_cand_onehot[NUM_CANDS],
    output logic                  o_one_bank_ok
);

  localparam int unsigned LEVELS = BW;
  localparam int unsigned RANK_W = $clog2(NUM_CANDS + 2);
  localparam logic [RANK_W-1:0] RANK_MAX = RANK_W'(NUM_CANDS + 1);

  typedef logic [RANK_W-1:0] rank_t;

  function automatic rank_t rank_add(rank_t a, rank_t b);
    logic [RANK_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, RANK_MAX}) ? RANK_MAX : sum[RANK_W-1:0];
  endfunction

  // inclusive prefix count of eligible banks, log depth
  rank_t prefix[NUM_BANKS];

  always_comb begin
    for (int i = 0; i < NUM_BANKS; i++) begin
      prefix[i] = rank_t'(i_eligible[i]);
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int i = NUM_BANKS - 1; i >= (1 << l); i--) begin
        prefix[i] = rank_add(prefix[i], prefix[i-(1<<l)]);
      end
    end
  end

  // k-th eligible bank
  logic [NUM_BANKS-1:0] hit[NUM_CANDS];
  logic [NUM_CANDS-1:0] cand_valid;
  bank_t cand_bank[NUM_CANDS];
  logic multi_free;

  always_comb begin
    for (int k = 0; k < NUM_CANDS; k++) begin
      cand_bank[k] = '0;
      for (int i = 0; i < NUM_BANKS; i++) begin
        hit[k][i] = i_eligible[i] && (prefix[i] == rank_t'(k + 1));
        cand_bank[k] = cand_bank[k] | (hit[k][i] ? bank_t'(i) : '0);
      end
      cand_valid[k] = |hit[k];
    end
  end

  assign multi_free = ($countones(i_has_free) > 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cand_valid  <= '0;
      o_one_bank_ok <= 1'b0;
      for (int k = 0; k < NUM_CANDS; k++) begin
        o_cand_onehot[k] <= '0;
      end
    end else begin
      o_cand_valid  <= cand_valid;
      o_one_bank_ok <= cand_valid[0] && !cand_valid[1] && !multi_free;
      for (int k = 0; k < NUM_CANDS; k++) begin
        o_cand_onehot[k] <= hit[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_CANDS; k++) begin
      o_cand_bank[k] <= cand_bank[k];
    end
  end

`ifndef SYNTHESIS
  a_banks_enough :
  assert property (@(posedge i_clk) NUM_BANKS >= NUM_CANDS && NUM_BANKS == (1 << BW));
  for (genvar k = 0; k < NUM_CANDS; k++) begin : g_check
    a_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_cand_onehot[k]
    ) && (o_cand_valid[k] == (|o_cand_onehot[k])));
  end
  logic [NUM_BANKS-1:0] cand_any;

  always_comb begin
    cand_any = '0;
    for (int k = 0; k < NUM_CANDS; k++) begin
      cand_any = cand_any | o_cand_onehot[k];
    end
  end

  a_cands_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      cand_any
  ) == $countones(
      o_cand_valid
  ));
  a_cands_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((o_cand_valid >> 1) & ~o_cand_valid) == '0);
`endif

endmodule
