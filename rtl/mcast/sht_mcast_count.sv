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

  // launched table geometry, one word per clear cycle
  localparam int unsigned LAUNCH_WORDS = 1024;
  localparam int unsigned LAUNCH_WORD_AW = $clog2(LAUNCH_WORDS);
  localparam int unsigned LAUNCH_ENTRIES = NUM_CELLS / LAUNCH_WORDS;
  localparam int unsigned LAUNCH_ENTRY_AW = $clog2(LAUNCH_ENTRIES);
  localparam int unsigned LAUNCH_W = LAUNCH_ENTRIES * REFCNT_W;

  typedef logic [LAUNCH_WORD_AW-1:0] launch_word_t;
  typedef logic [LAUNCH_ENTRY_AW-1:0] launch_entry_t;
  typedef logic [LAUNCH_ENTRIES-1:0][REFCNT_W-1:0] launch_data_t;

  // release of a copy that counts down its packet
  logic count_down;
  launch_word_t head_word;
  launch_entry_t head_entry;

  // read stage
  logic dec_valid_r;
  cell_id_t dec_cell_r;
  launch_word_t dec_word;
  launch_entry_t dec_entry;
  cls_rel_t dec_cls_r;
  logic new_word_hit;
  logic old_word_hit;
  logic new_word_hit_r;
  logic new_entry_hit_r;
  logic old_word_hit_r;
  logic old_entry_hit_r;

  // count stage
  refcnt_t copies_rdata;
  launch_data_t launched_rdata;
  launch_data_t launched_word;
  launch_data_t launched_new;
  refcnt_t done_old;
  refcnt_t done_new;
  logic last_copy;
  refcnt_t launched_value;

  // write-backs of the last two cycles, which the read stage does not see
  logic wb_valid_r;
  launch_word_t wb_word_r;
  launch_entry_t wb_entry_r;
  refcnt_t wb_value_r;
  launch_entry_t wb_old_entry_r;
  refcnt_t wb_old_value_r;

  // clear after reset
  logic [LAUNCH_WORD_AW:0] clear_count_r;
  logic clearing;

  logic launched_we;
  launch_word_t launched_waddr;
  launch_data_t launched_wdata;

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
  assign count_down  = i_rel_valid && i_rel_mcast && i_rel.class_release;
  assign head_word   = i_rel_head[CELL_W-1:LAUNCH_ENTRY_AW];
  assign head_entry  = i_rel_head[LAUNCH_ENTRY_AW-1:0];

  // copies of each packet, written once by its set
  assign o_set_ready = i_rst_n;

  sht_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(REFCNT_W)
  ) u_copies (
      .i_clk  (i_clk),
      .i_re   (count_down),
      .i_raddr(i_rel_head),
      .o_rdata(copies_rdata),
      .i_we   (i_set_valid && o_set_ready),
      .i_waddr(i_set_cell),
      .i_wdata(i_set_copies)
  );

  // Copies counted down so far, in whole words so that the clear fits the init window.
  // The write is registered in the wrapper to keep the count off the macro pins, so a
  // read misses the write-backs of its own cycle and the cycle before.
  sht_ram_1r1w #(
      .DEPTH(LAUNCH_WORDS),
      .WIDTH(LAUNCH_W),
      .WRITE_AHEAD(1'b1)
  ) u_launched (
      .i_clk  (i_clk),
      .i_re   (count_down),
      .i_raddr(head_word),
      .o_rdata(launched_rdata),
      .i_we   (launched_we),
      .i_waddr(launched_waddr),
      .i_wdata(launched_wdata)
  );

  // read stage
  assign dec_word = dec_cell_r[CELL_W-1:LAUNCH_ENTRY_AW];
  assign dec_entry = dec_cell_r[LAUNCH_ENTRY_AW-1:0];
  assign new_word_hit = dec_valid_r && dec_word == head_word;
  assign old_word_hit = wb_valid_r && wb_word_r == head_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      new_word_hit_r <= 1'b0;
      new_entry_hit_r <= 1'b0;
      old_word_hit_r <= 1'b0;
      old_entry_hit_r <= 1'b0;
    end else begin
      dec_valid_r <= count_down;
      new_word_hit_r <= new_word_hit;
      new_entry_hit_r <= new_word_hit && dec_entry == head_entry;
      old_word_hit_r <= old_word_hit;
      old_entry_hit_r <= old_word_hit && wb_entry_r == head_entry;
    end
    if (count_down) begin
      dec_cell_r <= i_rel_head;
      dec_cls_r.iclass <= i_rel.iclass;
      dec_cls_r.cells <= i_rel.cells;
    end
  end

  // each missed write-back changed one entry, laid over the word read, the newer last
  always_comb begin
    launched_word = launched_rdata;
    if (old_word_hit_r) begin
      launched_word[wb_old_entry_r] = wb_old_value_r;
    end
    if (new_word_hit_r) begin
      launched_word[wb_entry_r] = wb_value_r;
    end
  end

  // count stage
  always_comb begin
    if (new_entry_hit_r) begin
      done_old = wb_value_r;
    end else if (old_entry_hit_r) begin
      done_old = wb_old_value_r;
    end else begin
      done_old = launched_rdata[dec_entry];
    end
  end

  assign done_new = done_old + 1'b1;
  assign last_copy = (done_new == copies_rdata);
  assign launched_value = last_copy ? '0 : done_new;

  always_comb begin
    launched_new = launched_word;
    launched_new[dec_entry] = launched_value;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= dec_valid_r;
    end
    wb_word_r <= dec_word;
    wb_entry_r <= dec_entry;
    wb_value_r <= launched_value;
    wb_old_entry_r <= wb_entry_r;
    wb_old_value_r <= wb_value_r;
  end

  // clear
  assign clearing = !clear_count_r[LAUNCH_WORD_AW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_count_r <= '0;
    end else if (clearing) begin
      clear_count_r <= clear_count_r + 1'b1;
    end
  end

  assign launched_we = clearing || dec_valid_r;
  assign launched_waddr = clearing ? clear_count_r[LAUNCH_WORD_AW-1:0] : dec_word;
  assign launched_wdata = clearing ? '0 : launched_new;

  // class release of the last copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cls_valid_r <= 1'b0;
    end else begin
      cls_valid_r <= dec_valid_r && last_copy;
    end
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

  initial begin
    a_launch_geometry :
    assert (LAUNCH_WORDS * LAUNCH_ENTRIES == NUM_CELLS && LAUNCH_ENTRIES == 2 ** LAUNCH_ENTRY_AW)
    else $fatal(1, "sht_mcast_count: cells do not fill the launched words");
  end

  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_cls_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_cls_valid |-> $past(
      count_down, CLS_LAT
  ))
  else $error("sht_mcast_count: class release not %0d cycles after its copy", CLS_LAT);

  a_cls_of_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && count_down ##1 last_copy |=> o_cls_valid && o_cls.iclass == $past(
      i_rel.iclass, 2
  ) && o_cls.cells == $past(
      i_rel.cells, 2
  ))
  else $error("sht_mcast_count: last copy left without its class release");

  a_count_below_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_valid_r |-> copies_rdata >= refcnt_t'(2) && done_old < copies_rdata)
  else
    $error(
        "sht_mcast_count: cell %0h counted %0d of %0d copies", dec_cell_r, done_new, copies_rdata
    );

  a_no_count_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing |-> !count_down)
  else $error("sht_mcast_count: copy counted down while the launched table is cleared");

  a_clear_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !clearing |=> !clearing)
  else $error("sht_mcast_count: clear started again without a reset");

  a_write_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(clearing && dec_valid_r))
  else $error("sht_mcast_count: count write-back during the clear");

  a_set_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_valid |-> o_set_ready)
  else $error("sht_mcast_count: set held");

  a_set_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set_valid |-> i_set_copies >= refcnt_t'(2))
  else $error("sht_mcast_count: set of %0d copies", i_set_copies);

  a_pass_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid == i_rel_valid &&
      (!i_rel_valid || o_rel.class_release == (i_rel.class_release && !i_rel_mcast)))
  else $error("sht_mcast_count: release not passed through");
`endif

endmodule
