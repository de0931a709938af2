module sht_sched_port
  import sht_pkg::*;
  import sht_sched_pkg::*;
(
    input  logic       [NUM_PORTS-1:0] i_ready,
    input  logic       [NUM_PORTS-1:0] i_blocked,
    input  logic       [NUM_PORTS-1:0] i_brief,
    input  logic       [NUM_PORTS-1:0] i_pass1,
    input  logic       [NUM_PORTS-1:0] i_pass2,
    input  logic       [NUM_PORTS-1:0] i_strict,
    input  deficit_t                   i_deficit[NUM_PORTS],
    input  qbytes_t                    i_quantum[NUM_PORTS],
    input  pkt_bytes_t                 i_size   [NUM_PORTS],
    input  port_t                      i_pointer,
    output logic                       o_any,
    output logic                       o_launch,
    output port_t                      o_port,
    output logic                       o_changed,
    output deficit_t                   o_deficit[NUM_PORTS],
    output logic       [NUM_PORTS-1:0] o_touched,
    output port_t                      o_pointer
);

  logic [NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0] blocked;
  logic [NUM_PORTS-1:0] first_ready;
  deficit_t no_spend[NUM_PORTS];

  // First pass ahead of the second. With no port eligible the loop does not run, so blocked
  // ports alone never gain a quantum.
  always_comb begin
    first_ready = i_ready & i_pass1;
    if (first_ready != '0) begin
      eligible = first_ready;
      blocked  = i_blocked & i_pass1;
    end else begin
      eligible = i_ready & i_pass2;
      blocked  = i_blocked & i_pass2;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      no_spend[p] = '0;
    end
    o_any = eligible != '0;
    if (!o_any) begin
      blocked = '0;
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
      .i_brief   (i_brief),
      .i_deficit (i_deficit),
      .i_spend   (no_spend),
      .i_quantum (i_quantum),
      .i_size    (i_size),
      .i_alt_size('0),
      .i_use_alt ('0),
      .i_pointer (i_pointer),
      .o_select  (o_launch),
      .o_index   (o_port),
      .o_changed (o_changed),
      .o_deficit (o_deficit),
      .o_touched (o_touched),
      .o_pointer (o_pointer)
  );

endmodule
