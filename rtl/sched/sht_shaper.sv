module sht_shaper
  import sht_pkg::*;
  import sht_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_charge_enable,
    input  logic       [RATE_W-1:0] i_cir,
    input  logic       [RATE_W-1:0] i_pir,
    input  logic       [RATE_W-1:0] i_cbs,
    input  logic       [RATE_W-1:0] i_pbs,
    input  logic                    i_charge_valid,
    input  pkt_bytes_t              i_charge_bytes,
    output logic                    o_cir_ok,
    output logic                    o_pir_ok
);

  localparam int unsigned BUCKETS = 2;
  localparam int unsigned CIR = 0;
  localparam int unsigned PIR = 1;

  localparam int unsigned UPPER_W = BUCKET_W - FRACTION_W;
  localparam int unsigned LOW_W = UPPER_W / 2;
  localparam int unsigned HIGH_W = UPPER_W - LOW_W;

  typedef logic [UPPER_W-1:0] upper_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic [FRACTION_W-1:0] fraction_t;

  // A bucket is held in three segments, its fraction and the low and high halves of its byte
  // part, with the carry of each of the two lower adds registered and taken by the next segment
  // in the next cycle. The bucket is the sum of the segments and the two carries, so no add spans
  // more than one segment in a cycle. Its sign and debt flags are kept in flops of their own,
  // exact for the bucket of their cycle.
  fraction_t fraction_r[BUCKETS];
  fraction_t fraction_nxt[BUCKETS];
  low_t low_r[BUCKETS];
  low_t low_nxt[BUCKETS];
  high_t high_r[BUCKETS];
  high_t high_nxt[BUCKETS];
  logic [BUCKETS-1:0] low_carry_r;
  logic [BUCKETS-1:0] low_carry_nxt;
  logic [BUCKETS-1:0] high_carry_r;
  logic [BUCKETS-1:0] high_carry_nxt;
  logic [BUCKETS-1:0] negative_r;
  logic [BUCKETS-1:0] negative_nxt;
  logic [BUCKETS-1:0] debt_r;
  logic [BUCKETS-1:0] debt_nxt;
  fraction_t rate_fraction_r[BUCKETS];
  upper_t rate_less_charge_r[BUCKETS];
  upper_t cap_less_charge_r[BUCKETS];
  fraction_t limit_fraction_r[BUCKETS];
  upper_t limit_r[BUCKETS];
  upper_t limit_low_carry_r[BUCKETS];
  high_t limit_high_carry_r[BUCKETS];
  high_t limit_both_carries_r[BUCKETS];
  logic [RATE_W-1:0] rate[BUCKETS];
  logic [RATE_W-1:0] burst[BUCKETS];
  upper_t charge[BUCKETS];

  always_comb begin
    rate[CIR]  = i_cir;
    rate[PIR]  = i_pir;
    burst[CIR] = i_cbs;
    burst[PIR] = i_pbs;
  end

  // Charge stage. The enable is the shaper's SHAPER_EN of the launch's grant cycle, so a packet is
  // charged as it was selected. A bucket more than 2^24 bytes in debt takes no further charge. It
  // can only get there in the second pass with a CIR far below the PIR, and the floor keeps it
  // from wrapping. The test reads the bucket a cycle before the charge lands, which is safe because
  // no other charge of this shaper is in flight then.
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      charge[b] = '0;
      if (i_charge_valid && i_charge_enable && !debt_r[b]) begin
        charge[b] = upper_t'(i_charge_bytes);
      end
    end
  end

  // Terms of the next update, from the configuration of this cycle, so that a commit changes the
  // whole rate and burst at once. The cap test compares the held segments, without their
  // carries, with the cap less the rate less those carries, so there is one limit for each pair
  // of carries, all formed here.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUCKETS; b++) begin
      upper_t rate_bytes;
      upper_t fraction_any;
      rate_bytes   = upper_t'(rate[b][RATE_W-1:FRACTION_W]);
      fraction_any = upper_t'(rate[b][FRACTION_W-1:0] != '0);
      rate_fraction_r[b] <= rate[b][FRACTION_W-1:0];

      // A launch register that is not yet reset can show a launch in a one-cycle reset, so the
      // reset drops the charge at these registers, behind the subtract.
      if (!i_rst_n) begin
        rate_less_charge_r[b] <= rate_bytes;
        cap_less_charge_r[b]  <= upper_t'(burst[b]);
      end else begin
        rate_less_charge_r[b] <= rate_bytes - charge[b];
        cap_less_charge_r[b]  <= upper_t'(burst[b]) - charge[b];
      end
      limit_fraction_r[b] <= fraction_t'(0) - rate[b][FRACTION_W-1:0];
      limit_r[b] <= upper_t'(burst[b]) - rate_bytes - fraction_any;
      limit_low_carry_r[b] <= upper_t'(burst[b]) + ~rate_bytes - fraction_any;
      limit_high_carry_r[b] <= high_t'((upper_t'(burst[b]) - rate_bytes - fraction_any
          - upper_t'(1 << LOW_W)) >> LOW_W);
      limit_both_carries_r[b] <= high_t'((upper_t'(burst[b]) + ~rate_bytes - fraction_any
          - upper_t'(1 << LOW_W)) >> LOW_W);
    end
  end

  // bucket update: fill, cap and the registered charge
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      logic [FRACTION_W:0] fraction_sum;
      logic [LOW_W:0] low_sum;
      high_t high_sum;
      upper_t limit;
      logic high_greater;
      logic high_equal;
      logic low_greater;
      logic low_equal;
      logic capped;
      logic [1:0] step;
      logic near;
      fraction_sum = {1'b0, fraction_r[b]} + {1'b0, rate_fraction_r[b]};
      low_sum = {1'b0, low_r[b]} + {1'b0, rate_less_charge_r[b][LOW_W-1:0]}
          + (LOW_W + 1)'(low_carry_r[b]);
      high_sum = high_r[b] + rate_less_charge_r[b][UPPER_W-1:LOW_W] + high_t'(high_carry_r[b]);

      // cap: the bucket plus the rate is above the cap
      limit = low_carry_r[b] ? limit_low_carry_r[b] : limit_r[b];
      if (high_carry_r[b]) begin
        limit[UPPER_W-1:LOW_W] = low_carry_r[b] ? limit_both_carries_r[b] : limit_high_carry_r[b];
      end
      high_greater = $signed(high_r[b]) > $signed(limit[UPPER_W-1:LOW_W]);
      high_equal = high_r[b] == limit[UPPER_W-1:LOW_W];
      low_greater = low_r[b] > limit[LOW_W-1:0];
      low_equal = low_r[b] == limit[LOW_W-1:0];
      capped = high_greater || (high_equal && low_greater)
          || (high_equal && low_equal && fraction_r[b] > limit_fraction_r[b]);

      // The byte part of the next bucket is the high half plus a step of up to two, from its own
      // carry and from a low half that its carry fills.
      step = 2'(low_sum[LOW_W]) + 2'(fraction_sum[FRACTION_W] && low_sum[LOW_W-1:0] == '1);
      near = high_sum[HIGH_W-3:1] == '1 && (high_sum[0] ? step != 2'd0 : step == 2'd2);
      if (capped) begin
        fraction_nxt[b] = '0;
        low_nxt[b] = cap_less_charge_r[b][LOW_W-1:0];
        high_nxt[b] = cap_less_charge_r[b][UPPER_W-1:LOW_W];
        low_carry_nxt[b] = 1'b0;
        high_carry_nxt[b] = 1'b0;
        negative_nxt[b] = cap_less_charge_r[b][UPPER_W-1];
        debt_nxt[b] = cap_less_charge_r[b][UPPER_W-1:UPPER_W-2] == 2'b10;
      end else begin
        fraction_nxt[b] = fraction_sum[FRACTION_W-1:0];
        low_nxt[b] = low_sum[LOW_W-1:0];
        high_nxt[b] = high_sum;
        low_carry_nxt[b] = fraction_sum[FRACTION_W];
        high_carry_nxt[b] = low_sum[LOW_W];
        negative_nxt[b] = high_sum[HIGH_W-1] && !(near && high_sum[HIGH_W-2]);
        debt_nxt[b] = high_sum[HIGH_W-1:HIGH_W-2] == 2'b10 && !near;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BUCKETS; b++) begin
        fraction_r[b] <= '0;
        low_r[b] <= '0;
        high_r[b] <= '0;
      end
      low_carry_r <= '0;
      high_carry_r <= '0;
      negative_r <= '0;
      debt_r <= '0;
    end else begin
      fraction_r <= fraction_nxt;
      low_r <= low_nxt;
      high_r <= high_nxt;
      low_carry_r <= low_carry_nxt;
      high_carry_r <= high_carry_nxt;
      negative_r <= negative_nxt;
      debt_r <= debt_nxt;
    end
  end

  assign o_cir_ok = !negative_r[CIR];
  assign o_pir_ok = !negative_r[PIR];

`ifndef SYNTHESIS
  localparam bucket_t FLOOR = -(bucket_t'(1) <<< (BUCKET_W - 2))
      - bucket_t'({MAX_PKT_BYTES, FRACTION_W'(0)});

  bucket_t cap_r[BUCKETS];
  bucket_t cap_d1_r[BUCKETS];
  bucket_t rate_r[BUCKETS];
  upper_t charge_r[BUCKETS];
  logic started_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUCKETS; b++) begin
      cap_r[b] <= bucket_t'({burst[b], FRACTION_W'(0)});
      rate_r[b] <= bucket_t'(rate[b]);
      charge_r[b] <= charge[b];
    end
    cap_d1_r  <= cap_r;
    started_r <= i_rst_n;
  end

  for (genvar b = 0; b < BUCKETS; b++) begin : g_checks
    bucket_t level;
    bucket_t level_nxt;
    bucket_t filled;
    bucket_t cap_before;
    assign level = bucket_t'({high_r[b], low_r[b], fraction_r[b]})
        + bucket_t'({high_carry_r[b], (LOW_W - 1)'(0), low_carry_r[b], FRACTION_W'(0)});
    assign level_nxt = bucket_t'({high_nxt[b], low_nxt[b], fraction_nxt[b]})
        + bucket_t'({high_carry_nxt[b], (LOW_W - 1)'(0), low_carry_nxt[b], FRACTION_W'(0)});
    assign cap_before = cap_d1_r[b];
    assign filled = (level + rate_r[b] > cap_r[b]) ? cap_r[b] : level + rate_r[b];

    a_level_below_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> level <= cap_before)
    else $error("sht_shaper: bucket %0d above its cap", b);

    a_level_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) level >= FLOOR)
    else $error("sht_shaper: bucket %0d below its floor", b);

    // the segmented update against the plain one
    a_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        started_r |-> level_nxt == filled - bucket_t'({charge_r[b], FRACTION_W'(0)}))
    else $error("sht_shaper: bucket %0d update differs from fill, cap and charge", b);

    a_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        negative_r[b] == level[BUCKET_W-1]
        && debt_r[b] == (level[BUCKET_W-1:BUCKET_W-2] == 2'b10))
    else $error("sht_shaper: bucket %0d sign or debt flag differs from the bucket", b);
  end
`endif

endmodule
