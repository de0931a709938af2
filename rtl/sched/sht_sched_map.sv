module sht_sched_map
  import sht_pkg::*;
  import sht_sched_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  eclass_cfg_t                  i_eclass_cfg[NUM_ECLASS],
    input  logic                         i_restart,
    output logic        [NUM_QUEUES-1:0] o_valid,
    output eclass_t                      o_class     [NUM_QUEUES],
    output logic                         o_sweeping
);

  localparam int unsigned STEPS = NUM_QUEUES / LANES;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LIMIT_W = QID_W + 1;

  logic [LIMIT_W-1:0] base_r[NUM_ECLASS];
  logic [LIMIT_W-1:0] limit_r[NUM_ECLASS];
  logic active_r;
  logic active_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic [NUM_QUEUES-1:0] valid_r;
  logic [NUM_QUEUES-1:0] valid_nxt;
  eclass_t class_r[NUM_QUEUES];
  logic [LANES-1:0] lane_hit;
  eclass_t lane_class[LANES];

  // range bounds, registered so the compare starts from flops
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      base_r[e]  <= LIMIT_W'(i_eclass_cfg[e].qbase);
      limit_r[e] <= LIMIT_W'(i_eclass_cfg[e].qbase) + i_eclass_cfg[e].qcount;
    end
  end

  // sweep control
  always_comb begin
    active_nxt = active_r;
    step_nxt   = step_r;
    if (i_restart) begin
      active_nxt = 1'b1;
      step_nxt   = '0;
    end else if (active_r) begin
      step_nxt = step_r + 1'b1;
      if (step_r == STEP_W'(STEPS - 1)) begin
        active_nxt = 1'b0;
      end
    end
  end

  // lane compare
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [LIMIT_W-1:0] queue;
      queue = LIMIT_W'({step_r, LANE_W'(l)});
      lane_hit[l] = 1'b0;
      lane_class[l] = '0;
      for (int e = NUM_ECLASS - 1; e >= 0; e--) begin
        if (queue >= base_r[e] && queue < limit_r[e]) begin
          lane_hit[l]   = 1'b1;
          lane_class[l] = eclass_t'(e);
        end
      end
    end
  end

  always_comb begin
    valid_nxt = valid_r;
    if (active_r && !i_restart) begin
      for (int l = 0; l < LANES; l++) begin
        valid_nxt[{step_r, LANE_W'(l)}] = lane_hit[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b1;
      step_r   <= '0;
      valid_r  <= '0;
    end else begin
      active_r <= active_nxt;
      step_r   <= step_nxt;
      valid_r  <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active_r && !i_restart) begin
      for (int l = 0; l < LANES; l++) begin
        class_r[{step_r, LANE_W'(l)}] <= lane_class[l];
      end
    end
  end

  assign o_valid = valid_r;
  assign o_class = class_r;
  assign o_sweeping = active_r;

`ifndef SYNTHESIS
  a_sweep_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && step_r == STEP_W'(STEPS - 1) && !i_restart |=> !active_r)
  else $error("sht_sched_map: sweep did not end after its last step");
`endif

endmodule
