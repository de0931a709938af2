module sht_mcast_count
  import sht_pkg::*;
#(
    parameter int unsigned SET_DEPTH = 4
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_set_valid,
    input  cell_id_t i_set_cell,
    input  refcnt_t  i_set_copies,
    output logic     o_set_ready,
    input  logic     i_rel_valid,
    input  adm_rel_t i_rel,
    input  logic     i_rel_mcast,
    input  cell_id_t i_rel_head,
    output logic     o_rel_valid,
    output adm_rel_t o_rel,
    output logic     o_cls_valid,
    output cls_rel_t o_cls
);

  // release of a copy that counts down its packet
  logic count_down;

  // read stage
  logic dec_valid_r;
  cell_id_t dec_cell_r;
  cls_rel_t dec_cls_r;
  refcnt_t ram_count;
  refcnt_t count_old;
  refcnt_t count_new;

  // sets waiting for the write port, oldest at the head
  localparam int unsigned SET_AW = $clog2(SET_DEPTH);
  localparam int unsigned SET_CNT_W = $clog2(SET_DEPTH + 1);
  logic [SET_DEPTH-1:0] set_live_r;
  cell_id_t set_cell_r[SET_DEPTH];
  refcnt_t set_copies_r[SET_DEPTH];
  logic [SET_AW-1:0] set_head_r;
  logic [SET_AW-1:0] set_tail_r;
  logic [SET_CNT_W-1:0] set_count_r;
  logic [SET_DEPTH-1:0] set_hit;
  logic set_found;
  refcnt_t set_found_copies;
  logic set_drain;

  // write port and the last write, for the read in flight behind it
  logic set_take;
  logic wr_valid;
  cell_id_t wr_cell;
  refcnt_t wr_count;
  logic last_valid_r;
  cell_id_t last_cell_r;
  refcnt_t last_count_r;

  logic cls_valid_r;
  cls_rel_t cls_r;

  // pass-through, class held back for the last copy
  assign o_rel_valid = i_rel_valid;

  always_comb begin
    o_rel = i_rel;
    if (i_rel_mcast) begin
      o_rel.class_release = 1'b0;
    end
  end

  // a refilled copy was counted at its spill pop and comes with no class release
  assign count_down = i_rel_valid && i_rel_mcast && i_rel.class_release;

  sht_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(REFCNT_W)
  ) u_count (
      .i_clk  (i_clk),
      .i_re   (count_down),
      .i_raddr(i_rel_head),
      .o_rdata(ram_count),
      .i_we   (wr_valid),
      .i_waddr(wr_cell),
      .i_wdata(wr_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
    end else begin
      dec_valid_r <= count_down;
    end
    if (count_down) begin
      dec_cell_r <= i_rel_head;
      dec_cls_r.iclass <= i_rel.iclass;
      dec_cls_r.cells <= i_rel.cells;
    end
  end

  // A set still waiting for the write port holds the count of its cell. Otherwise
  // the RAM returns old data when the write of the previous cycle hits the same
  // cell, so that write is taken over the RAM output.
  always_comb begin
    set_found = 1'b0;
    set_found_copies = '0;
    for (int i = 0; i < SET_DEPTH; i++) begin
      set_hit[i] = set_live_r[i] && set_cell_r[i] == dec_cell_r;
      if (set_hit[i]) begin
        set_found = 1'b1;
        set_found_copies = set_found_copies | set_copies_r[i];
      end
    end
  end

  always_comb begin
    if (set_found) begin
      count_old = set_found_copies;
    end else if (last_valid_r && last_cell_r == dec_cell_r) begin
      count_old = last_count_r;
    end else begin
      count_old = ram_count;
    end
  end

  assign count_new = count_old - 1'b1;

  // Sets queue ahead of the write port and take it when no write-back does, so a
  // packet's first copy waits only for room in the queue.
  assign o_set_ready = i_rst_n && (set_count_r != SET_CNT_W'(SET_DEPTH));
  assign set_take = i_set_valid && o_set_ready;
  assign set_drain = !dec_valid_r && (set_count_r != '0);
  assign wr_valid = dec_valid_r || (set_drain && set_live_r[set_head_r]);
  assign wr_cell = dec_valid_r ? dec_cell_r : set_cell_r[set_head_r];
  assign wr_count = dec_valid_r ? count_new : set_copies_r[set_head_r];

  // a write-back from a waiting set replaces it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_live_r  <= '0;
      set_head_r  <= '0;
      set_tail_r  <= '0;
      set_count_r <= '0;
    end else begin
      set_head_r  <= set_head_r + SET_AW'(set_drain);
      set_tail_r  <= set_tail_r + SET_AW'(set_take);
      set_count_r <= set_count_r + SET_CNT_W'(set_take) - SET_CNT_W'(set_drain);
      for (int i = 0; i < SET_DEPTH; i++) begin
        if ((dec_valid_r && set_hit[i]) || (set_drain && SET_AW'(i) == set_head_r)) begin
          set_live_r[i] <= 1'b0;
        end
      end
      if (set_take) begin
        set_live_r[set_tail_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (set_take) begin
      set_cell_r[set_tail_r]   <= i_set_cell;
      set_copies_r[set_tail_r] <= i_set_copies;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      cls_valid_r  <= 1'b0;
    end else begin
      last_valid_r <= wr_valid;
      cls_valid_r  <= dec_valid_r && count_new == '0;
    end
    last_cell_r  <= wr_cell;
    last_count_r <= wr_count;
    if (dec_valid_r) begin
      cls_r <= dec_cls_r;
    end
  end

  assign o_cls_valid = cls_valid_r;
  assign o_cls = cls_r;

`ifndef SYNTHESIS
  localparam int unsigned CLS_LAT = 2;

  // release at launch + QM_LAUNCH_LAT, class applied one cycle after o_cls and seen one later
  if (QM_LAUNCH_LAT + CLS_LAT + 2 > REL_LAT_MAX) begin : g_budget
    $error("sht_mcast_count: class release misses REL_LAT_MAX");
  end

  a_cls_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cls_valid |-> $past(
      count_down, CLS_LAT
  ))
  else $error("sht_mcast_count: class release not %0d cycles after its copy", CLS_LAT);

  a_cls_of_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_down ##1 (count_new == '0) |=> o_cls_valid && o_cls.iclass == $past(
      i_rel.iclass, 2
  ) && o_cls.cells == $past(
      i_rel.cells, 2
  ))
  else $error("sht_mcast_count: last copy left without its class release");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid_r |-> count_old != '0)
  else $error("sht_mcast_count: cell %0h counted below zero", dec_cell_r);

  initial begin
    a_set_depth :
    assert (SET_DEPTH == 2 ** SET_AW)
    else $fatal(1, "sht_mcast_count: set queue pointers wrap at a power of two");
  end

  a_one_waiting_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(set_hit))
  else $error("sht_mcast_count: two waiting sets of cell %0h", dec_cell_r);

  a_set_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid |-> i_set_copies >= refcnt_t'(2))
  else $error("sht_mcast_count: set of %0d copies", i_set_copies);

  a_set_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid && !o_set_ready |=> i_set_valid && $stable(
      i_set_cell
  ) && $stable(
      i_set_copies
  ))
  else $error("sht_mcast_count: set changed while held");

  a_pass_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid == i_rel_valid &&
      (!i_rel_valid || o_rel.class_release == (i_rel.class_release && !i_rel_mcast)))
  else $error("sht_mcast_count: release not passed through");
`endif

endmodule
