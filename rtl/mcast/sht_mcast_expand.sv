module sht_mcast_expand
  import sht_pkg::*;
  import sht_mcast_pkg::*;
#(
    parameter  int unsigned COPY_DEPTH = 64,
    localparam int unsigned COPY_CNT_W = $clog2(COPY_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // admitted copies in entry order
    input  logic                   i_copy_valid,
    input  copy_t                  i_copy,
    output logic                   o_copy_pop,
    output logic  [COPY_CNT_W-1:0] o_copy_count,

    // written packets from ingress
    input  logic     i_end_valid,
    input  pkt_end_t i_end,
    output logic     o_end_ready,

    // early TLAST corrections
    output logic     o_rel_valid,
    output adm_rel_t o_rel,
    input  logic     i_rel_ready,

    // copies-left table
    output logic     o_cnt_set_valid,
    output cell_id_t o_cnt_set_cell,
    output refcnt_t  o_cnt_set_copies,
    input  logic     i_cnt_set_ready,

    // queue manager, from a register
    output logic    o_enq_valid,
    output qm_enq_t o_enq,
    input  logic    i_enq_ready
);

  localparam int unsigned COPY_AW = $clog2(COPY_DEPTH);

  // copy FIFO
  copy_t copy_r[COPY_DEPTH];
  logic [COPY_AW-1:0] copy_wr_ptr_r;
  logic [COPY_AW-1:0] copy_rd_ptr_r;
  logic [COPY_CNT_W-1:0] copy_count_r;
  logic copy_full;
  logic copy_empty;
  copy_t copy_head;
  copy_t correction_copy;

  // expansion
  refcnt_t sent_r;
  refcnt_t sent_nxt;
  logic set_done_r;
  logic set_done_nxt;
  refcnt_t corrected_r;
  refcnt_t corrected_nxt;
  logic last_correction;
  logic head_valid;
  logic first_out;
  logic last_out;
  logic replicated;
  logic need_set;
  logic need_rel;
  logic enq_room;
  logic enq_push;
  qm_enq_t enq_next;

  // enqueue register
  logic enq_valid_r;
  qm_enq_t enq_r;

  // copy FIFO in flops, also read at an offset from its head for the corrections
  assign copy_full = (copy_count_r == COPY_CNT_W'(COPY_DEPTH));
  assign copy_empty = (copy_count_r == '0);
  assign copy_head = copy_r[copy_rd_ptr_r];
  assign correction_copy = copy_r[copy_rd_ptr_r+COPY_AW'(corrected_r)];
  assign o_copy_pop = enq_push;
  assign o_copy_count = copy_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_wr_ptr_r <= '0;
      copy_rd_ptr_r <= '0;
      copy_count_r  <= '0;
    end else begin
      copy_wr_ptr_r <= copy_wr_ptr_r + COPY_AW'(i_copy_valid);
      copy_rd_ptr_r <= copy_rd_ptr_r + COPY_AW'(enq_push);
      copy_count_r  <= copy_count_r + COPY_CNT_W'(i_copy_valid) - COPY_CNT_W'(enq_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_copy_valid) begin
      copy_r[copy_wr_ptr_r] <= i_copy;
    end
  end

  // expansion, one copy per cycle
  assign head_valid = i_end_valid && !copy_empty;
  assign first_out = (sent_r == '0);
  assign last_out = ((sent_r + 1'b1) == i_end.copies);
  assign replicated = (i_end.copies >= refcnt_t'(2));
  assign need_set = first_out && replicated && !set_done_r;
  assign need_rel = (i_end.unused_cells != '0) && (corrected_r != i_end.copies);
  assign last_correction = (corrected_r + 1'b1) == i_end.copies;

  assign o_cnt_set_valid = head_valid && need_set;
  assign o_cnt_set_cell = i_end.head.c0;
  assign o_cnt_set_copies = i_end.copies;

  // every correction of a packet is made before its first copy is queued, the last
  // one at the latest in the cycle of that push
  assign o_rel_valid = head_valid && need_rel;
  always_comb begin
    o_rel = '0;
    o_rel.qid = correction_copy.qid;
    o_rel.iclass = i_end.iclass;
    o_rel.pool = correction_copy.pool;
    o_rel.charge = correction_copy.charge;
    o_rel.cells = i_end.unused_cells;
    o_rel.lossless = correction_copy.lossless;
    o_rel.class_release = (corrected_r == '0);
  end

  assign enq_room = !enq_valid_r || i_enq_ready;
  assign enq_push = head_valid && enq_room && (!need_set || i_cnt_set_ready) &&
      (!need_rel || (last_correction && i_rel_ready));
  assign o_end_ready = enq_push && last_out;

  always_comb begin
    enq_next = '0;
    enq_next.qid = copy_head.qid;
    enq_next.spill = copy_head.spill;
    enq_next.desc.head = i_end.head;
    enq_next.desc.bytes = i_end.bytes;
    enq_next.desc.cells = i_end.cells;
    enq_next.desc.iclass = i_end.iclass;
    enq_next.desc.pool = copy_head.pool;
    enq_next.desc.charge = copy_head.charge;
    enq_next.desc.lossless = copy_head.lossless;
    enq_next.desc.mark = copy_head.mark;
    enq_next.desc.err = i_end.err;
    enq_next.desc.mcast = replicated;
    enq_next.desc.class_last = !replicated;
  end

  always_comb begin
    sent_nxt = sent_r;
    set_done_nxt = set_done_r;
    corrected_nxt = corrected_r;
    if (o_cnt_set_valid && i_cnt_set_ready) begin
      set_done_nxt = 1'b1;
    end
    if (o_rel_valid && i_rel_ready) begin
      corrected_nxt = corrected_r + 1'b1;
    end
    if (enq_push) begin
      if (last_out) begin
        sent_nxt = '0;
        set_done_nxt = 1'b0;
        corrected_nxt = '0;
      end else begin
        sent_nxt = sent_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
      set_done_r <= 1'b0;
      corrected_r <= '0;
    end else begin
      sent_r <= sent_nxt;
      set_done_r <= set_done_nxt;
      corrected_r <= corrected_nxt;
    end
  end

  // The enqueue leaves from a register, so the copy FIFO read stays off the queue
  // manager's table addresses.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else if (enq_room) begin
      enq_valid_r <= enq_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_push) begin
      enq_r <= enq_next;
    end
  end

  assign o_enq_valid = enq_valid_r;
  assign o_enq = enq_r;

  // the full flag is read by an assertion
  logic unused_signals;
  assign unused_signals = ^{copy_full, correction_copy.spill, correction_copy.mark};

`ifndef SYNTHESIS
  initial begin
    a_copy_depth :
    assert (COPY_DEPTH == 2 ** COPY_AW)
    else $fatal(1, "sht_mcast_expand: copy FIFO pointers wrap at a power of two");
  end

  a_copy_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_valid |-> !copy_full);
  a_copies_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end_valid |-> i_end.copies != '0 && 32'(copy_count_r) + 32'(sent_r) >= 32'(i_end.copies));
  a_enq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq
  ));
  a_rel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ));
  a_set_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cnt_set_valid && !i_cnt_set_ready |=> o_cnt_set_valid && $stable(
      o_cnt_set_cell
  ) && $stable(
      o_cnt_set_copies
  ));
  a_no_copy_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_push |-> !copy_empty);
  a_corrections_before_first_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq_push && i_end.unused_cells != '0 |-> corrected_r == i_end.copies || (last_correction && o_rel_valid && i_rel_ready));
  a_set_before_first_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq_push && first_out && replicated |-> set_done_r || (o_cnt_set_valid && i_cnt_set_ready));
`endif

endmodule
