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

  bucket_t level_r[BUCKETS];
  bucket_t level_nxt[BUCKETS];
  bucket_t cap_r[BUCKETS];
  bucket_t cap_less_rate_r[BUCKETS];
  bucket_t rate_r[BUCKETS];
  bucket_t rate[BUCKETS];
  bucket_t cap[BUCKETS];
  bucket_t charge;

  always_comb begin
    rate[CIR] = bucket_t'(i_cir);
    rate[PIR] = bucket_t'(i_pir);
    cap[CIR]  = bucket_t'({i_cbs, FRACTION_W'(0)});
    cap[PIR]  = bucket_t'({i_pbs, FRACTION_W'(0)});
  end

  // Fill, cap and charge in one cycle. The cap test compares against cap minus rate, so the add
  // and the compare run side by side, and the level is formed with and without the charge, so
  // the enable and the charge's valid only pick one.
  always_comb begin
    charge = bucket_t'({i_charge_bytes, FRACTION_W'(0)});
    for (int b = 0; b < BUCKETS; b++) begin
      bucket_t filled;
      bucket_t charged;
      if (level_r[b] > cap_less_rate_r[b]) begin
        filled  = cap_r[b];
        charged = cap_r[b] - charge;
      end else begin
        filled  = level_r[b] + rate_r[b];
        charged = level_r[b] + rate_r[b] - charge;
      end
      level_nxt[b] = filled;

      // A bucket more than 2^24 bytes in debt takes no further charge. It can only get there in
      // the second pass with a CIR far below the PIR, and the floor keeps it from wrapping.
      if (i_charge_valid && i_enable && level_r[b][BUCKET_W-1:BUCKET_W-2] != 2'b10) begin
        level_nxt[b] = charged;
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

  // limits follow the configuration one cycle late
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUCKETS; b++) begin
      cap_r[b] <= cap[b];
      rate_r[b] <= rate[b];
      cap_less_rate_r[b] <= cap[b] - rate[b];
    end
  end

  assign o_cir_ok = !level_r[CIR][BUCKET_W-1];
  assign o_pir_ok = !level_r[PIR][BUCKET_W-1];

`ifndef SYNTHESIS
  localparam bucket_t FLOOR = -(bucket_t'(1) <<< (BUCKET_W - 2))
      - bucket_t'({MAX_PKT_BYTES, FRACTION_W'(0)});

  bucket_t cap_d1_r[BUCKETS];
  logic started_r;

  always_ff @(posedge i_clk) begin
    cap_d1_r  <= cap_r;
    started_r <= i_rst_n;
  end

  for (genvar b = 0; b < BUCKETS; b++) begin : g_checks
    bucket_t level;
    bucket_t cap_before;
    assign level = level_r[b];
    assign cap_before = cap_d1_r[b];

    a_level_below_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> level <= cap_before)
    else $error("sht_shaper: bucket %0d above its cap", b);

    a_level_floor :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) level >= FLOOR)
    else $error("sht_shaper: bucket %0d below its floor", b);
  end
`endif

endmodule
