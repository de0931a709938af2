module sht_dram_arb_buf #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic [      1:0] o_count,
    output logic             o_full_nxt
);

  // two entries, the older one always in the head register, so the outputs are flops
  logic head_valid_r;
  logic head_valid_nxt;
  logic [WIDTH-1:0] head_r;
  logic tail_valid_r;
  logic tail_valid_nxt;
  logic [WIDTH-1:0] tail_r;
  logic push_ok;
  logic pop_ok;
  logic head_load;
  logic head_from_tail;
  logic tail_load;

  assign push_ok = i_push && !tail_valid_r;
  assign pop_ok = i_pop && head_valid_r;
  assign head_load = !head_valid_r || pop_ok;
  assign head_from_tail = head_load && tail_valid_r;
  assign tail_load = push_ok && head_valid_r && !pop_ok;

  always_comb begin
    head_valid_nxt = head_valid_r;
    tail_valid_nxt = tail_valid_r;
    if (head_load) begin
      head_valid_nxt = tail_valid_r || push_ok;
      tail_valid_nxt = 1'b0;
    end
    if (tail_load) begin
      tail_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      tail_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
      tail_valid_r <= tail_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_from_tail) begin
      head_r <= tail_r;
    end else if (head_load && push_ok) begin
      head_r <= i_data;
    end
    if (tail_load) begin
      tail_r <= i_data;
    end
  end

  assign o_data  = head_r;
  assign o_empty = !head_valid_r;
  assign o_full  = tail_valid_r;
  assign o_count = {tail_valid_r, head_valid_r && !tail_valid_r};
  assign o_full_nxt = tail_valid_nxt;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("sht_dram_arb_buf: push while full");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("sht_dram_arb_buf: pop while empty");
  a_tail_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> head_valid_r);
`endif

endmodule
