module sht_sched_port
  import sht_pkg::*;
  import sht_sched_pkg::*;
(
    input  logic       [NUM_PORTS-1:0] i_ready,
    input  logic       [NUM_PORTS-1:0] i_waiting,
    input  logic       [NUM_PORTS-1:0] i_spent,
    input  logic       [NUM_PORTS-1:0] i_pass1,
    input  logic       [NUM_PORTS-1:0] i_pass2,
    input  logic       [NUM_PORTS-1:0] i_strict,
    input  logic       [NUM_PORTS-1:0] i_strict_pending,
    input  logic       [NUM_PORTS-1:0] i_strict_passed,
    input  logic       [NUM_PORTS-1:0] i_in_progress,
    input  deficit_t                   i_deficit       [NUM_PORTS],
    input  qbytes_t                    i_quantum       [NUM_PORTS],
    input  pkt_bytes_t                 i_size          [NUM_PORTS],
    input  pkt_bytes_t                 i_alt_size,
    input  logic       [NUM_PORTS-1:0] i_use_alt,
    input  port_t                      i_pointer,
    output logic                       o_launch,
    output port_t                      o_port,
    output logic                       o_changed,
    output deficit_t                   o_deficit       [NUM_PORTS],
    output logic       [NUM_PORTS-1:0] o_touched,
    output port_t                      o_pointer,
    output logic       [NUM_PORTS-1:0] o_hold
);

  logic [NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0] blocked;
  logic [NUM_PORTS-1:0] first_ready;

  // first pass ahead of the second
  always_comb begin
    first_ready = i_ready & ~i_spent & i_pass1;
    if (first_ready != '0) begin
      eligible = first_ready;
      blocked  = ((i_ready & i_spent) | i_waiting) & i_pass1;
    end else begin
      eligible = i_ready & ~i_spent & i_pass2;
      blocked  = ((i_ready & i_spent) | i_waiting) & i_pass2;
    end

    // A strict port that has work and credits but cannot launch now (it launched in the last
    // cycle, its packet is in progress or it waits for a selection) lets one packet of a lower
    // port go, and then holds the lower ports until its own next launch. Lower ports are also
    // held while one of them is in progress, so they never take both egress slots from it.
    o_hold = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      logic pass_ok;
      logic lower_busy;
      pass_ok = i_pass1[p] || (i_pass2[p] && first_ready == '0);
      lower_busy = 1'b0;
      for (int l = 0; l < NUM_PORTS; l++) begin
        if (i_in_progress[l] && l != p && !(i_strict[l] && l < p)) begin
          lower_busy = 1'b1;
        end
      end
      if (i_strict_pending[p] && (i_strict_passed[p] || lower_busy) && pass_ok) begin
        o_hold = '0;
        o_hold[p] = 1'b1;
      end
    end
    if (o_hold != '0) begin
      eligible = eligible & i_strict & ((o_hold - NUM_PORTS'(1)) | o_hold);
      blocked  = '0;
    end
  end

  sht_sched_pick #(
      .CHILDREN(NUM_PORTS)
  ) u_pick (
      .i_eligible(eligible),
      .i_blocked (blocked),
      .i_strict  (i_strict),
      .i_charge  (1'b1),
      .i_may_wait(1'b0),
      .i_deficit (i_deficit),
      .i_quantum (i_quantum),
      .i_size    (i_size),
      .i_alt_size(i_alt_size),
      .i_use_alt (i_use_alt),
      .i_pointer (i_pointer),
      .o_select  (o_launch),
      .o_index   (o_port),
      .o_changed (o_changed),
      .o_deficit (o_deficit),
      .o_touched (o_touched),
      .o_pointer (o_pointer)
  );

endmodule
