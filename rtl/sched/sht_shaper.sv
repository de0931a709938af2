module sht_shaper
  import sht_pkg::*;
  import sht_sched_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_enable,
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

  // the upper bits of a bucket hold whole bytes, split in two carry-select segments
  localparam int unsigned UPPER_W = BUCKET_W - FRACTION_W;
  localparam int unsigned LOW_SEGMENT_W = UPPER_W / 2;
  localparam int unsigned HIGH_SEGMENT_W = UPPER_W - LOW_SEGMENT_W;
  localparam int unsigned COMPARE_W = BUCKET_W / 3;

  typedef logic [UPPER_W-1:0] upper_t;
  typedef logic [FRACTION_W-1:0] fraction_t;

  bucket_t level_r[BUCKETS];
  bucket_t level_nxt[BUCKETS];
  bucket_t cap_less_rate_r[BUCKETS];
  fraction_t rate_fraction_r[BUCKETS];
  upper_t rate_less_charge_r[BUCKETS];
  upper_t cap_less_charge_r[BUCKETS];
  logic [RATE_W-1:0] rate[BUCKETS];
  logic [RATE_W-1:0] burst[BUCKETS];
  bucket_t cap[BUCKETS];
  upper_t charge[BUCKETS];

  // signed compare in three segments, so that no carry chain spans the bucket
  function automatic logic above(bucket_t value, bucket_t limit);
    logic [BUCKET_W-1:0] a;
    logic [BUCKET_W-1:0] b;
    logic [2:0] greater;
    logic [2:1] equal;
    a = {~value[BUCKET_W-1], value[BUCKET_W-2:0]};
    b = {~limit[BUCKET_W-1], limit[BUCKET_W-2:0]};
    for (int s = 0; s < 3; s++) begin
      greater[s] = a[s*COMPARE_W+:COMPARE_W] > b[s*COMPARE_W+:COMPARE_W];
    end
    for (int s = 1; s < 3; s++) begin
      equal[s] = a[s*COMPARE_W+:COMPARE_W] == b[s*COMPARE_W+:COMPARE_W];
    end
    return greater[2] || (equal[2] && greater[1]) || (equal[2] && equal[1] && greater[0]);
  endfunction

  always_comb begin
    rate[CIR]  = i_cir;
    rate[PIR]  = i_pir;
    burst[CIR] = i_cbs;
    burst[PIR] = i_pbs;
    for (int b = 0; b < BUCKETS; b++) begin
      cap[b] = bucket_t'({burst[b], FRACTION_W'(0)});
    end
  end

  // Charge stage. A bucket more than 2^24 bytes in debt takes no further charge. It can only get
  // there in the second pass with a CIR far below the PIR, and the floor keeps it from wrapping.
  // The test reads the bucket a cycle before the charge lands, which is safe because no other
  // charge of this shaper is in flight then.
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      charge[b] = '0;
      if (i_rst_n && i_charge_valid && i_enable
          && level_r[b][BUCKET_W-1:BUCKET_W-2] != 2'b10) begin
        charge[b] = upper_t'(i_charge_bytes);
      end
    end
  end

  // Terms of the next update, from the configuration of this cycle, so that a commit changes the
  // whole rate and burst at once.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUCKETS; b++) begin
      rate_fraction_r[b] <= rate[b][FRACTION_W-1:0];
      rate_less_charge_r[b] <= upper_t'(rate[b][RATE_W-1:FRACTION_W]) - charge[b];
      cap_less_charge_r[b] <= upper_t'(burst[b]) - charge[b];
      cap_less_rate_r[b] <= cap[b] - bucket_t'(rate[b]);
    end
  end

  // Bucket update: fill, cap and the registered charge. The fraction add picks one of two
  // precomputed sums for each upper segment.
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      logic [FRACTION_W:0] low_sum;
      logic [LOW_SEGMENT_W:0] mid_sum[2];
      logic [HIGH_SEGMENT_W-1:0] high_sum[2];
      logic mid_carry;
      logic [LOW_SEGMENT_W-1:0] mid;
      logic [HIGH_SEGMENT_W-1:0] high;
      upper_t level_upper;
      upper_t delta;
      level_upper = level_r[b][BUCKET_W-1:FRACTION_W];
      delta = rate_less_charge_r[b];
      low_sum = {1'b0, level_r[b][FRACTION_W-1:0]} + {1'b0, rate_fraction_r[b]};
      for (int c = 0; c < 2; c++) begin
        mid_sum[c] = {1'b0, level_upper[LOW_SEGMENT_W-1:0]} + {1'b0, delta[LOW_SEGMENT_W-1:0]}
            + (LOW_SEGMENT_W + 1)'(c);
        high_sum[c] = level_upper[UPPER_W-1:LOW_SEGMENT_W] + delta[UPPER_W-1:LOW_SEGMENT_W]
            + HIGH_SEGMENT_W'(c);
      end
      mid = mid_sum[low_sum[FRACTION_W]][LOW_SEGMENT_W-1:0];
      mid_carry = mid_sum[low_sum[FRACTION_W]][LOW_SEGMENT_W];
      high = high_sum[mid_carry];
      if (above(level_r[b], cap_less_rate_r[b])) begin
        level_nxt[b] = {cap_less_charge_r[b], FRACTION_W'(0)};
      end else begin
        level_nxt[b] = {high, mid, low_sum[FRACTION_W-1:0]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BUCKETS; b++) begin
        level_r[b] <= '0;
      end
    end else begin
      level_r <= level_nxt;
    end
  end

  assign o_cir_ok = !level_r[CIR][BUCKET_W-1];
  assign o_pir_ok = !level_r[PIR][BUCKET_W-1];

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
      cap_r[b] <= cap[b];
      rate_r[b] <= bucket_t'(rate[b]);
      charge_r[b] <= charge[b];
    end
    cap_d1_r  <= cap_r;
    started_r <= i_rst_n;
  end

  for (genvar b = 0; b < BUCKETS; b++) begin : g_checks
    bucket_t level;
    bucket_t cap_before;
    bucket_t filled;
    assign level = level_r[b];
    assign cap_before = cap_d1_r[b];
    assign filled = (level_r[b] + rate_r[b] > cap_r[b]) ? cap_r[b] : level_r[b] + rate_r[b];

    a_level_below_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> level <= cap_before)
    else $error("sht_shaper: bucket %0d above its cap", b);

    a_level_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) level >= FLOOR)
    else $error("sht_shaper: bucket %0d below its floor", b);

    // the segmented update against the plain one
    a_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        started_r |-> level_nxt[b] == filled - bucket_t'({charge_r[b], FRACTION_W'(0)}))
    else $error("sht_shaper: bucket %0d update differs from fill, cap and charge", b);
  end
`endif

endmodule
