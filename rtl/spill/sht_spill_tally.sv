module sht_spill_tally
  import sht_pkg::*;
  import sht_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // part-read packet loaded with the queue's state
    input logic       i_load,
    input pkt_cells_t i_load_unstaged,
    input owed_t      i_load_owed,

    // descriptors of taken pops, in pop order
    input logic       i_desc_valid,
    input pkt_cells_t i_desc_cells,
    input charge_e    i_desc_charge,
    input pool_t      i_desc_pool,

    // spill reads taken by the cell buffer
    input logic i_read,

    // release of the sums, while the turn holds its reads
    input  qid_t       i_qid,
    input  logic       i_flush,
    output logic       o_rel_valid,
    input  logic       i_rel_ready,
    output spill_rel_t o_rel,
    output logic       o_pending,

    // charge of the packet being read, stored with its chain
    output owed_t      o_owed,
    output pkt_cells_t o_left
);

  localparam int unsigned OWED_DEPTH = POPPED_DEPTH + 4;

  typedef struct packed {
    pkt_cells_t cells;
    owed_t owed;
  } owed_pkt_t;

  // charges in pop order
  owed_pkt_t pushed;
  owed_pkt_t head;
  logic queue_empty;
  logic queue_pop;

  assign pushed = '{
          cells: i_desc_cells,
          owed: '{min: i_desc_charge == CHG_MIN, pool: i_desc_pool}
      };

  sht_fifo #(
      .DEPTH(OWED_DEPTH),
      .WIDTH($bits(owed_pkt_t))
  ) u_owed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_desc_valid),
      .i_data (pushed),
      .o_full (),
      .i_pop  (queue_pop),
      .o_data (head),
      .o_empty(queue_empty),
      .o_count()
  );

  // The next packet is taken as soon as the one before has no cell left, as the walk
  // takes it, so that a packet taken and not yet read is the one stored with the chain.
  // A read in the cycle of the take is charged to the taken packet.
  pkt_cells_t left_r;
  pkt_cells_t left_nxt;
  owed_t owed_r;
  owed_t owed_nxt;
  owed_t read_owed;

  assign queue_pop = (left_r == '0) && !queue_empty;
  assign read_owed = queue_pop ? head.owed : owed_r;

  always_comb begin
    left_nxt = left_r;
    owed_nxt = owed_r;
    if (queue_pop) begin
      left_nxt = head.cells;
      owed_nxt = head.owed;
    end
    if (i_read) begin
      left_nxt = left_nxt - 1'b1;
    end
    if (i_load) begin
      left_nxt = i_load_unstaged;
      owed_nxt = i_load_owed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else begin
      left_r <= left_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    owed_r <= owed_nxt;
  end

  // sums of the reads since the last release
  spill_rel_cnt_t cells_r;
  spill_rel_cnt_t min_r;
  spill_rel_cnt_t [NUM_POOLS-1:0] pool_r;
  logic take;

  assign o_pending = cells_r != '0;
  assign o_rel_valid = i_flush && o_pending;
  assign take = o_rel_valid && i_rel_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cells_r <= '0;
      min_r   <= '0;
      pool_r  <= '0;
    end else if (take) begin
      cells_r <= '0;
      min_r   <= '0;
      pool_r  <= '0;
    end else if (i_read) begin
      cells_r <= cells_r + 1'b1;
      if (read_owed.min) begin
        min_r <= min_r + 1'b1;
      end else begin
        pool_r[read_owed.pool] <= pool_r[read_owed.pool] + 1'b1;
      end
    end
  end

  assign o_rel  = '{qid: i_qid, cells: cells_r, min_cells: min_r, pool_cells: pool_r};
  assign o_owed = owed_r;
  assign o_left = left_r;

`ifndef SYNTHESIS
  a_read_has_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read && (left_r == '0)) |-> !queue_empty && (head.cells != '0))
  else $error("sht_spill_tally: spill read with no popped packet to charge");
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> !u_owed.o_full)
  else $error("sht_spill_tally: popped packet with no room for its charge");
  a_no_read_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_flush))
  else $error("sht_spill_tally: spill read while the sums are released");
  a_load_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> queue_empty && !i_read && !i_desc_valid)
  else $error("sht_spill_tally: state loaded with popped packets still charged");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> (cells_r != '1))
  else $error("sht_spill_tally: read sums overflow");
  a_spilled_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid |-> (i_desc_charge == CHG_MIN) || (i_desc_charge == CHG_POOL))
  else $error("sht_spill_tally: popped packet charged to headroom or refill");
  a_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ))
  else $error("sht_spill_tally: read release withdrawn or changed before it was taken");
`endif

endmodule
