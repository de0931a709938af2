module sht_cellfree_fifo
  import sht_pkg::row_t;
#(
    parameter int unsigned BANK_ROWS = sht_pkg::BANK_ROWS,
    localparam int unsigned RW = $clog2(BANK_ROWS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_pop,
    input  logic i_pop_two,
    input  logic i_push,
    input  row_t i_push_row,
    output logic o_has_rows,
    output logic o_head_valid,
    output logic o_second_valid,
    output row_t o_head_row,
    output row_t o_second_row
);

  localparam int unsigned HEAD_SLOTS = 2;

  // rows at or above fresh_r have never been handed out
  logic [RW:0] fresh_r;
  logic [RW:0] fresh_nxt;
  logic [RW-1:0] wr_ptr_r;
  logic [RW-1:0] wr_ptr_nxt;
  logic [RW-1:0] rd_ptr_r;
  logic [RW-1:0] rd_ptr_nxt;
  logic [RW:0] stored_r;
  logic [RW:0] stored_nxt;
  logic inflight_r;
  logic [1:0] held_r;
  logic [1:0] held_nxt;
  logic [RW-1:0] slot_r[HEAD_SLOTS];
  logic [RW-1:0] slot_nxt[HEAD_SLOTS];

  logic fresh_left;
  logic room;
  logic push_direct;
  logic take_fresh;
  logic take_stored;
  logic push_stored;
  logic [RW-1:0] ram_rdata;
  logic [RW-1:0] push_row;
  logic [1:0] pops;
  logic [1:0] kept;
  logic [1:0] fill;
  logic new_valid;
  logic [RW-1:0] new_row;

  assign push_row = i_push_row[RW-1:0];
  assign fresh_left = (fresh_r != (RW + 1)'(BANK_ROWS));
  assign pops = i_pop_two ? 2'd2 : {1'b0, i_pop};
  assign kept = held_r - pops;

  // one refill per cycle, decided from registered state
  assign room = (held_r + {1'b0, inflight_r}) < 2'(HEAD_SLOTS);
  assign push_direct = i_push && room;
  assign take_fresh = room && !i_push && fresh_left;
  assign take_stored = room && !i_push && !fresh_left && (stored_r != '0);
  assign push_stored = i_push && !room;

  assign new_valid = push_direct || take_fresh;
  assign new_row = push_direct ? push_row : fresh_r[RW-1:0];

  sht_ram_1r1w #(
      .DEPTH(BANK_ROWS),
      .WIDTH(RW)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (take_stored),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (push_stored),
      .i_waddr(wr_ptr_r),
      .i_wdata(push_row)
  );

  // head slots after pops, then arrivals in order
  always_comb begin
    slot_nxt[0] = slot_r[0];
    slot_nxt[1] = slot_r[1];
    if (pops == 2'd1) begin
      slot_nxt[0] = slot_r[1];
    end
    fill = kept;
    if (inflight_r) begin
      if (fill == 2'd0) begin
        slot_nxt[0] = ram_rdata;
      end else begin
        slot_nxt[1] = ram_rdata;
      end
      fill = fill + 2'd1;
    end
    if (new_valid) begin
      if (fill == 2'd0) begin
        slot_nxt[0] = new_row;
      end else begin
        slot_nxt[1] = new_row;
      end
      fill = fill + 2'd1;
    end
    held_nxt = fill;
  end

  always_comb begin
    fresh_nxt  = fresh_r + {{RW{1'b0}}, take_fresh};
    rd_ptr_nxt = rd_ptr_r + {{(RW - 1) {1'b0}}, take_stored};
    wr_ptr_nxt = wr_ptr_r + {{(RW - 1) {1'b0}}, push_stored};
    stored_nxt = stored_r + {{RW{1'b0}}, push_stored} - {{RW{1'b0}}, take_stored};
  end

  // two fresh rows sit in the head slots straight out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= (RW + 1)'(HEAD_SLOTS);
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      inflight_r <= 1'b0;
      held_r <= 2'(HEAD_SLOTS);
      slot_r[0] <= '0;
      slot_r[1] <= RW'(1);
    end else begin
      fresh_r <= fresh_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      stored_r <= stored_nxt;
      inflight_r <= take_stored;
      held_r <= held_nxt;
      slot_r[0] <= slot_nxt[0];
      slot_r[1] <= slot_nxt[1];
    end
  end

  assign o_has_rows = (held_r != 2'd0) || inflight_r || (stored_r != '0) || fresh_left;
  assign o_head_valid = (held_r != 2'd0);
  assign o_second_valid = (held_r == 2'd2);
  assign o_head_row = row_t'(slot_r[0]);
  assign o_second_row = row_t'(slot_r[1]);

`ifndef SYNTHESIS
  // rows handed out and not yet returned
  logic [BANK_ROWS-1:0] taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else begin
      if (pops != 2'd0) begin
        taken_r[slot_r[0]] <= 1'b1;
      end
      if (pops == 2'd2) begin
        taken_r[slot_r[1]] <= 1'b1;
      end
      if (i_push) begin
        taken_r[push_row] <= 1'b0;
      end
    end
  end

  a_rows_power_of_two :
  assert property (@(posedge i_clk) (BANK_ROWS == (1 << RW)) && (BANK_ROWS >= 2));
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pops <= held_r)
  else $error("sht_cellfree_fifo: pop of an empty head");
  a_pop_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop_two && !i_pop));
  a_pop_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pops != 2'd0) |-> !taken_r[slot_r[0]])
  else $error("sht_cellfree_fifo: row %0d handed out twice", slot_r[0]);
  a_pop_two_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pops == 2'd2) |-> !taken_r[slot_r[1]] && (slot_r[1] != slot_r[0]))
  else $error("sht_cellfree_fifo: row %0d handed out twice", slot_r[1]);
  a_push_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> taken_r[push_row])
  else $error("sht_cellfree_fifo: free of free row %0d", push_row);
  a_push_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (int'(i_push_row) < BANK_ROWS));
  a_stored_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= (RW + 1)'(BANK_ROWS));
  a_slots_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= 2'(HEAD_SLOTS));
`endif

endmodule
