module sht_ingress
  import sht_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 16,
    parameter int unsigned DESC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // ingress stream
    input  logic                   i_in_tvalid,
    output logic                   o_in_tready,
    input  logic [BEAT_DATA_W-1:0] i_in_tdata,
    input  logic [BEAT_KEEP_W-1:0] i_in_tkeep,
    input  logic                   i_in_tlast,
    input  logic [  IN_USER_W-1:0] i_in_tuser,

    // replication
    output logic     o_pkt_req_valid,
    output pkt_req_t o_pkt_req,
    input  logic     i_pkt_req_ready,
    input  logic     i_pkt_dec_valid,
    input  pkt_dec_t i_pkt_dec,

    // cell buffer writes
    output logic                       o_cbw_valid,
    input  logic                       i_cbw_ready,
    output logic    [ BEAT_DATA_W-1:0] o_cbw_data,
    output logic                       o_cbw_two,
    output logic                       o_cbw_sop,
    output logic                       o_cbw_eop,
    output refcnt_t                    o_cbw_refcnt,
    output logic    [LAST_BYTES_W-1:0] o_cbw_last_bytes,
    input  logic                       i_cbw_pair_valid,
    input  pair_t                      i_cbw_pair,

    // written packets
    output logic     o_end_valid,
    output pkt_end_t o_end,
    input  logic     i_end_ready,

    output logic o_len_err,
    output logic o_qid_err
);

  localparam int unsigned BEAT_W = $bits(ing_beat_t);
  localparam int unsigned DEC_W = $bits(pkt_dec_t);
  localparam int unsigned END_W = $bits(pkt_end_t);
  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned BEAT_AW = $clog2(BEAT_DEPTH);
  localparam int unsigned BEAT_CNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;

  typedef enum logic [1:0] {
    PKT_IDLE,
    PKT_WRITE,
    PKT_DISCARD
  } pkt_state_e;

  // accept side
  in_user_t user;
  logic beat_fire;
  logic first_beat;
  logic length_ok;
  logic port_ok;
  logic accepted_kind;
  logic request;
  logic beat_fifo_full;
  ing_beat_t beat_in;

  pkt_state_e pkt_state_r;
  pkt_state_e pkt_state_nxt;
  pkt_bytes_t remain_r;
  pkt_bytes_t remain_nxt;
  pkt_bytes_t seen_r;
  pkt_bytes_t seen_nxt;
  pkt_bytes_t length_r;
  pkt_bytes_t length_nxt;
  iclass_t iclass_r;
  iclass_t iclass_nxt;

  pkt_bytes_t beat_remain;
  pkt_bytes_t beat_seen;
  pkt_bytes_t beat_length;
  logic declared_last;
  logic early_last;
  logic late;
  pkt_bytes_t rest_bytes;
  pkt_bytes_t eff_bytes;
  pkt_cells_t eff_cells;

  // beat store
  logic [BEAT_CNT_W-1:0] beat_count_r;
  logic [BEAT_CNT_W-1:0] beat_count_nxt;
  logic [BEAT_CNT_W-1:0] ram_count_r;
  logic [BEAT_CNT_W-1:0] ram_count_nxt;
  logic [BEAT_AW-1:0] ram_wr_ptr_r;
  logic [BEAT_AW-1:0] ram_wr_ptr_nxt;
  logic [BEAT_AW-1:0] ram_rd_ptr_r;
  logic [BEAT_AW-1:0] ram_rd_ptr_nxt;
  logic ram_write;
  logic ram_read;
  logic ram_landing_r;
  logic [BEAT_W-1:0] ram_rdata;
  logic bypass;
  logic [1:0] out_kept;
  ing_beat_t out_r[OUT_DEPTH];
  ing_beat_t out_nxt[OUT_DEPTH];
  logic [OUT_DEPTH-1:0] out_valid_r;
  logic [OUT_DEPTH-1:0] out_valid_nxt;

  // write side
  ing_beat_t head;
  logic head_empty;
  logic beat_pop;
  pkt_dec_t dec_head;
  logic dec_empty;
  logic dec_full;
  logic dec_pop;
  logic admitted;
  logic can_go;
  logic writing;
  logic desc_space;
  logic [DESC_CNT_W-1:0] desc_count;
  logic desc_full;
  logic desc_empty;

  logic cur_admit_r;
  logic cur_admit_nxt;
  refcnt_t cur_copies_r;
  refcnt_t cur_copies_nxt;
  refcnt_t beat_copies;

  pair_t head_pair_r;
  logic sop_written_r;
  logic eop_pending_r;
  logic eop_pending_nxt;
  logic eop_was_sop_r;
  pkt_end_t eop_end_r;
  pkt_end_t eop_end_nxt;
  pkt_end_t desc_in;

  assign user = in_user_t'(i_in_tuser);

  // accept; only a first beat needs the request slot
  assign o_in_tready = i_rst_n && i_init_done && !beat_fifo_full && (!first_beat || i_pkt_req_ready);
  assign beat_fire = i_in_tvalid && o_in_tready;
  assign first_beat = (pkt_state_r == PKT_IDLE);
  assign length_ok = (user.length >= PKT_BYTES_W'(MIN_PKT_BYTES)) &&
      (user.length <= PKT_BYTES_W'(MAX_PKT_BYTES));
  assign port_ok = (user.port < port_t'(NUM_PORTS));
  assign accepted_kind = length_ok && port_ok;
  assign request = i_in_tvalid && i_rst_n && i_init_done && !beat_fifo_full && first_beat &&
      accepted_kind;

  assign beat_length = first_beat ? user.length : length_r;
  assign beat_remain = first_beat ? user.length : remain_r;
  assign beat_seen = (first_beat ? '0 : seen_r) + PKT_BYTES_W'(BEAT_BYTES);
  assign declared_last = (beat_remain <= PKT_BYTES_W'(BEAT_BYTES));
  assign early_last = i_in_tlast && !declared_last;
  assign late = declared_last && !i_in_tlast;
  assign rest_bytes = beat_remain - PKT_BYTES_W'(BEAT_BYTES);

  always_comb begin
    eff_bytes = beat_length;
    if (early_last) begin
      eff_bytes = beat_seen;
    end
    eff_cells = cells_of(eff_bytes);
  end

  always_comb begin
    beat_in = '0;
    beat_in.data = i_in_tdata;
    beat_in.sop = first_beat;
    beat_in.eop = declared_last || i_in_tlast;
    beat_in.discard = first_beat ? !accepted_kind : (pkt_state_r == PKT_DISCARD);
    beat_in.two = !declared_last || (beat_remain > PKT_BYTES_W'(CELL_BYTES));
    beat_in.last_bytes = early_last ? '0 : LAST_BYTES_W'(beat_length[5:0]);
    beat_in.err = early_last || late;
    beat_in.bytes = eff_bytes;
    beat_in.cells = eff_cells;
    beat_in.unused_cells = cells_of(beat_length) - eff_cells;
    beat_in.iclass = first_beat ? iclass_of(user.port, user.prio) : iclass_r;
  end

  always_comb begin
    pkt_state_nxt = pkt_state_r;
    remain_nxt = remain_r;
    seen_nxt = seen_r;
    length_nxt = length_r;
    iclass_nxt = iclass_r;
    if (beat_fire) begin
      remain_nxt = rest_bytes;
      seen_nxt   = beat_seen;
      if (first_beat) begin
        length_nxt = user.length;
        iclass_nxt = iclass_of(user.port, user.prio);
      end
      if (i_in_tlast) begin
        pkt_state_nxt = PKT_IDLE;
      end else if (beat_in.discard || declared_last) begin
        pkt_state_nxt = PKT_DISCARD;
      end else begin
        pkt_state_nxt = PKT_WRITE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_state_r <= PKT_IDLE;
      remain_r <= '0;
      seen_r <= '0;
      length_r <= '0;
      iclass_r <= '0;
    end else begin
      pkt_state_r <= pkt_state_nxt;
      remain_r <= remain_nxt;
      seen_r <= seen_nxt;
      length_r <= length_nxt;
      iclass_r <= iclass_nxt;
    end
  end

  // packet request at the first beat
  assign o_pkt_req_valid = request;
  always_comb begin
    o_pkt_req = '0;
    o_pkt_req.mcast = user.mcast;
    o_pkt_req.group = user.group;
    o_pkt_req.qid = user.qid;
    o_pkt_req.iclass = iclass_of(user.port, user.prio);
    o_pkt_req.cells = cells_of(user.length);
    o_pkt_req.bytes = user.length;
    o_pkt_req.ecn_capable = user.ecn_capable;
  end

  assign o_len_err = beat_fire && ((first_beat && !length_ok) ||
      (pkt_state_r != PKT_DISCARD && !beat_in.discard && (early_last || late)));
  assign o_qid_err = beat_fire && first_beat && length_ok && !port_ok;

  // beat store: a RAM behind a two-beat output buffer; a beat bypasses the RAM
  // while the buffer has room and nothing older waits, so the head is seen a cycle
  // after acceptance as with flops
  assign beat_fifo_full = (beat_count_r == BEAT_CNT_W'(BEAT_DEPTH));
  assign out_kept = 2'(out_valid_r[0]) + 2'(out_valid_r[1]) - 2'(beat_pop);
  assign bypass = beat_fire && (ram_count_r == '0) &&
      ((32'(out_kept) + 32'(ram_landing_r)) < OUT_DEPTH);
  assign ram_write = beat_fire && !bypass;
  assign ram_read = (ram_count_r != '0) && ((32'(out_kept) + 32'(ram_landing_r)) < OUT_DEPTH);

  always_comb begin
    beat_count_nxt = beat_count_r + BEAT_CNT_W'(beat_fire) - BEAT_CNT_W'(beat_pop);
    ram_count_nxt  = ram_count_r + BEAT_CNT_W'(ram_write) - BEAT_CNT_W'(ram_read);
    ram_wr_ptr_nxt = ram_wr_ptr_r;
    ram_rd_ptr_nxt = ram_rd_ptr_r;
    if (ram_write) begin
      ram_wr_ptr_nxt = (ram_wr_ptr_r == BEAT_AW'(BEAT_DEPTH - 1)) ? '0 : ram_wr_ptr_r + 1'b1;
    end
    if (ram_read) begin
      ram_rd_ptr_nxt = (ram_rd_ptr_r == BEAT_AW'(BEAT_DEPTH - 1)) ? '0 : ram_rd_ptr_r + 1'b1;
    end
  end

  sht_ram_1r1w #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(BEAT_W)
  ) u_beat_ram (
      .i_clk  (i_clk),
      .i_re   (ram_read),
      .i_raddr(ram_rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (ram_write),
      .i_waddr(ram_wr_ptr_r),
      .i_wdata(beat_in)
  );

  // pop, then append the landing read and the bypassed beat, oldest first
  always_comb begin
    out_nxt = out_r;
    out_valid_nxt = out_valid_r;
    if (beat_pop) begin
      out_nxt[0] = out_r[1];
      out_valid_nxt = {1'b0, out_valid_r[1]};
    end
    if (ram_landing_r) begin
      if (!out_valid_nxt[0]) begin
        out_nxt[0] = ing_beat_t'(ram_rdata);
        out_valid_nxt[0] = 1'b1;
      end else begin
        out_nxt[1] = ing_beat_t'(ram_rdata);
        out_valid_nxt[1] = 1'b1;
      end
    end
    if (bypass) begin
      if (!out_valid_nxt[0]) begin
        out_nxt[0] = beat_in;
        out_valid_nxt[0] = 1'b1;
      end else begin
        out_nxt[1] = beat_in;
        out_valid_nxt[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r  <= '0;
      ram_count_r   <= '0;
      ram_wr_ptr_r  <= '0;
      ram_rd_ptr_r  <= '0;
      ram_landing_r <= 1'b0;
      out_valid_r   <= '0;
    end else begin
      beat_count_r  <= beat_count_nxt;
      ram_count_r   <= ram_count_nxt;
      ram_wr_ptr_r  <= ram_wr_ptr_nxt;
      ram_rd_ptr_r  <= ram_rd_ptr_nxt;
      ram_landing_r <= ram_read;
      out_valid_r   <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign head = out_r[0];
  assign head_empty = !out_valid_r[0];

  // decisions wait for their first beat; at most one per beat held
  sht_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(DEC_W)
  ) u_dec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_pkt_dec_valid),
      .i_data (i_pkt_dec),
      .o_full (dec_full),
      .i_pop  (dec_pop),
      .o_data (dec_head),
      .o_empty(dec_empty),
      .o_count()
  );

  // write side
  assign beat_copies = head.sop ? dec_head.copies : cur_copies_r;
  assign admitted = head.sop ? dec_head.admit : cur_admit_r;
  assign desc_space = (32'(desc_count) + 32'(eop_pending_r)) < DESC_DEPTH;

  always_comb begin
    can_go = !head_empty;
    if (!head.discard) begin
      if (head.sop && dec_empty) begin
        can_go = 1'b0;
      end
      if (admitted && head.eop && !desc_space) begin
        can_go = 1'b0;
      end
    end
  end

  assign o_cbw_valid = can_go && !head.discard && admitted;
  assign writing = o_cbw_valid && i_cbw_ready;
  assign beat_pop = can_go && (!o_cbw_valid || i_cbw_ready);
  assign dec_pop = beat_pop && !head.discard && head.sop;

  assign o_cbw_data = head.data;
  assign o_cbw_two = head.two;
  assign o_cbw_sop = head.sop;
  assign o_cbw_eop = head.eop;
  assign o_cbw_refcnt = beat_copies;
  assign o_cbw_last_bytes = head.last_bytes;

  always_comb begin
    cur_admit_nxt  = cur_admit_r;
    cur_copies_nxt = cur_copies_r;
    if (dec_pop) begin
      cur_admit_nxt  = dec_head.admit;
      cur_copies_nxt = dec_head.copies;
    end
  end

  // packet end one cycle after the last write, when the head pair is known
  always_comb begin
    eop_pending_nxt = writing && head.eop;
    eop_end_nxt = eop_end_r;
    if (writing && head.eop) begin
      eop_end_nxt = '0;
      eop_end_nxt.bytes = head.bytes;
      eop_end_nxt.cells = head.cells;
      eop_end_nxt.unused_cells = head.unused_cells;
      eop_end_nxt.iclass = head.iclass;
      eop_end_nxt.err = head.err;
      eop_end_nxt.copies = beat_copies;
    end
  end

  always_comb begin
    desc_in = eop_end_r;
    desc_in.head = eop_was_sop_r ? i_cbw_pair : head_pair_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_admit_r <= 1'b0;
      cur_copies_r <= '0;
      sop_written_r <= 1'b0;
      eop_pending_r <= 1'b0;
      eop_was_sop_r <= 1'b0;
      eop_end_r <= '0;
      head_pair_r <= '0;
    end else begin
      cur_admit_r <= cur_admit_nxt;
      cur_copies_r <= cur_copies_nxt;
      sop_written_r <= writing && head.sop;
      eop_pending_r <= eop_pending_nxt;
      eop_was_sop_r <= writing && head.sop && head.eop;
      eop_end_r <= eop_end_nxt;
      if (sop_written_r && i_cbw_pair_valid) begin
        head_pair_r <= i_cbw_pair;
      end
    end
  end

  sht_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(END_W)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (eop_pending_r),
      .i_data (desc_in),
      .o_full (desc_full),
      .i_pop  (o_end_valid && i_end_ready),
      .o_data (o_end),
      .o_empty(desc_empty),
      .o_count(desc_count)
  );

  assign o_end_valid = !desc_empty;

`ifndef SYNTHESIS
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_in_tvalid && !o_in_tready && i_init_done |=> i_in_tvalid);
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_in_tvalid && !o_in_tready && i_init_done |=> $stable(
      i_in_tdata
  ) && $stable(
      i_in_tlast
  ));
  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_tready);
  a_beat_store_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(beat_count_r) == 32'(ram_count_r) + 32'(ram_landing_r) + 32'(out_valid_r[0]) +
      32'(out_valid_r[1]));
  a_out_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r[1] |-> out_valid_r[0]);
  a_no_beat_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_fire |-> !beat_fifo_full);
  a_dec_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt_dec_valid |-> !dec_full);
  a_desc_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eop_pending_r |-> !desc_full);
  a_pair_follows_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sop_written_r |-> i_cbw_pair_valid);
  a_cbw_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cbw_valid && !i_cbw_ready |=> o_cbw_valid && $stable(
      o_cbw_data
  ));
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_pkt_req_valid && !i_pkt_req_ready |=> o_pkt_req_valid && $stable(
      o_pkt_req
  ));
  a_end_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_end_valid && !i_end_ready |=> o_end_valid && $stable(
      o_end
  ));
  a_admitted_has_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_dec_valid |-> i_pkt_dec.admit == (i_pkt_dec.copies != '0));
`endif

endmodule
