module sht_mcast_count
  import sht_pkg::*;
(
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

  // The RAM returns old data when the write-back of the previous cycle hits the
  // same cell, so that write is taken over the RAM output.
  assign count_old = (last_valid_r && last_cell_r == dec_cell_r) ? last_count_r : ram_count;
  assign count_new = count_old - 1'b1;

  // write-back first, the set waits a cycle
  assign o_set_ready = i_rst_n && !dec_valid_r;
  assign set_take = i_set_valid && o_set_ready;
  assign wr_valid = dec_valid_r || set_take;
  assign wr_cell = dec_valid_r ? dec_cell_r : i_set_cell;
  assign wr_count = dec_valid_r ? count_new : i_set_copies;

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
