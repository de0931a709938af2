/* verilator lint_off UNUSEDPARAM */
module sht_deq_resv
  import sht_pkg::*;
#(
    parameter int unsigned RES_DEPTH = 8,
    // the launch latency is checked by assertions only
    parameter int unsigned LAUNCH_LAT = 4,
    localparam int unsigned PTR_W = (RES_DEPTH > 1) ? $clog2(RES_DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(RES_DEPTH + 1)
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_reserve_valid,
    input  port_t      i_reserve_port,
    output logic       o_ready,
    input  logic       i_fill_valid,
    // only the head, length, marks and queue of a descriptor are sent; its port is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  launch_t    i_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       o_head_valid,
    output port_t      o_head_port,
    output pair_t      o_head_pair,
    output pkt_bytes_t o_head_bytes,
    output pkt_beats_t o_head_beats,
    output eg_user_t   o_head_user,
    input  logic       i_take
);
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    pair_t      pair;
    pkt_bytes_t bytes;
    pkt_beats_t beats;
    eg_user_t   user;
  } entry_t;

  // entries in launch order
  port_t port_r[RES_DEPTH];
  entry_t entry_r[RES_DEPTH];
  logic [PTR_W-1:0] reserve_ptr_r;
  logic [PTR_W-1:0] fill_ptr_r;
  logic [PTR_W-1:0] take_ptr_r;
  logic [PTR_W-1:0] take_ptr_nxt;
  logic [COUNT_W-1:0] used_r;
  logic [COUNT_W-1:0] used_nxt;
  logic [COUNT_W-1:0] filled_r;
  logic [COUNT_W-1:0] filled_nxt;
  logic full_r;

  // registered head
  logic head_valid_r;
  port_t head_port_r;
  entry_t head_r;
  entry_t fill_entry;
  logic head_load;
  logic head_from_array;

  function automatic logic [PTR_W-1:0] ptr_after(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(RES_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    fill_entry.pair  = i_fill.desc.head;
    fill_entry.bytes = i_fill.desc.bytes;
    fill_entry.beats = beats_of(i_fill.desc.bytes);
    fill_entry.user  = '{err: i_fill.desc.err, mark: i_fill.desc.mark, qid: i_fill.qid};
  end

  // occupancy
  always_comb begin
    take_ptr_nxt = i_take ? ptr_after(take_ptr_r) : take_ptr_r;
    used_nxt = used_r + COUNT_W'(i_reserve_valid) - COUNT_W'(i_take);
    filled_nxt = filled_r + COUNT_W'(i_fill_valid) - COUNT_W'(i_take);
    head_load = !head_valid_r || i_take;
    head_from_array = filled_r > COUNT_W'(i_take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_ptr_r <= '0;
      fill_ptr_r <= '0;
      take_ptr_r <= '0;
      used_r <= '0;
      filled_r <= '0;
      full_r <= 1'b0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_reserve_valid) begin
        reserve_ptr_r <= ptr_after(reserve_ptr_r);
      end
      if (i_fill_valid) begin
        fill_ptr_r <= ptr_after(fill_ptr_r);
      end
      take_ptr_r <= take_ptr_nxt;
      used_r <= used_nxt;
      filled_r <= filled_nxt;
      full_r <= used_nxt >= COUNT_W'(RES_DEPTH - 1);
      head_valid_r <= filled_nxt != '0;
    end
  end

  // the head copies the next entry when it is taken, or the arriving descriptor when none is stored
  always_ff @(posedge i_clk) begin
    if (i_reserve_valid) begin
      port_r[reserve_ptr_r] <= i_reserve_port;
    end
    if (i_fill_valid) begin
      entry_r[fill_ptr_r] <= fill_entry;
    end
    if (head_load) begin
      head_r <= head_from_array ? entry_r[take_ptr_nxt] : fill_entry;
      head_port_r <= port_r[take_ptr_nxt];
    end
  end

  // Ready leaves room for one reservation beyond the one that may arrive in this cycle, because
  // the scheduler's launch follows the ready it saw by one cycle.
  assign o_ready = !full_r;
  assign o_head_valid = head_valid_r;
  assign o_head_port = head_port_r;
  assign o_head_pair = head_r.pair;
  assign o_head_bytes = head_r.bytes;
  assign o_head_beats = head_r.beats;
  assign o_head_user = head_r.user;

`ifndef SYNTHESIS
  a_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reserve_valid |-> used_r < COUNT_W'(RES_DEPTH))
  else $error("sht_deq_resv: reservation while all %0d entries are held", RES_DEPTH);

  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_reserve_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && i_reserve_valid |-> $past(
      o_ready
  ))
  else $error("sht_deq_resv: reservation that did not follow a ready cycle");

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_r <= COUNT_W'(RES_DEPTH) && filled_r <= used_r)
  else $error("sht_deq_resv: %0d entries held, %0d filled", used_r, filled_r);

  a_full_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      full_r == (used_r >= COUNT_W'(RES_DEPTH - 1)))
  else $error("sht_deq_resv: full flag out of step with the count");

  a_fill_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> used_r > filled_r)
  else $error("sht_deq_resv: descriptor without a reservation");

  a_fill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> i_fill.port == port_r[fill_ptr_r])
  else
    $error(
        "sht_deq_resv: descriptor for port %0d landed in a reservation for port %0d",
        i_fill.port,
        port_r[fill_ptr_r]
    );

  a_fill_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_reserve_valid |-> ##LAUNCH_LAT i_fill_valid)
  else $error("sht_deq_resv: descriptor not %0d cycles after its reservation", LAUNCH_LAT);

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r) - 32'(filled_r) <= 32'(LAUNCH_LAT))
  else $error("sht_deq_resv: more reservations waiting than the launch latency allows");

  a_take_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> head_valid_r)
  else $error("sht_deq_resv: take with no descriptor at the head");

  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r == (filled_r != '0))
  else $error("sht_deq_resv: head valid out of step with the filled count");

  a_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r |-> head_r == entry_r[take_ptr_r] && head_port_r == port_r[take_ptr_r])
  else $error("sht_deq_resv: head register differs from the oldest entry");
`endif

endmodule
