module sht_sched_mode
  import sht_pkg::*;
  import sht_sched_pkg::*;
#(
    parameter  int unsigned QUEUE_COUNT = sht_pkg::NUM_QUEUES,
    localparam int unsigned QUEUE_W     = $clog2(QUEUE_COUNT)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_write_valid,
    input  logic [    QUEUE_W-1:0] i_write_qid,
    input  logic                   i_write_strict,
    input  logic [  QUANTUM_W-1:0] i_write_quantum,
    input  logic                   i_commit,
    output logic [QUEUE_COUNT-1:0] o_strict,
    output logic [QUEUE_COUNT-1:0] o_strict_next,
    output logic [QUEUE_COUNT-1:0] o_big
);

  typedef logic [QUEUE_COUNT-1:0] queue_set_t;

  // shadow copies follow every write of the register table's shadow bank
  queue_set_t shadow_strict_r;
  queue_set_t shadow_big_r;
  queue_set_t strict_r;
  queue_set_t big_r;

  // The register table refreshes its new shadow bank from the new active bank after a commit.
  // That is the former shadow bank, which the shadow copies here still hold, so they need no
  // refresh of their own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_strict_r <= '0;
      shadow_big_r <= '1;
      strict_r <= '0;
      big_r <= '1;
    end else begin
      if (i_write_valid) begin
        shadow_strict_r[i_write_qid] <= i_write_strict;
        shadow_big_r[i_write_qid] <= quantum_big(i_write_quantum);
      end
      if (i_commit) begin
        strict_r <= shadow_strict_r;
        big_r <= shadow_big_r;
      end
    end
  end

  assign o_strict = strict_r;
  assign o_strict_next = i_commit ? shadow_strict_r : strict_r;
  assign o_big = big_r;

`ifndef SYNTHESIS
  a_no_write_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write_valid && i_commit))
  else $error("sht_sched_mode: shadow write in the cycle of a commit");
`endif

endmodule
