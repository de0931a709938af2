module sht_refill_commit
  import sht_pkg::*;
  import sht_refill_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // next burst to commit
    input  logic                         i_pick_valid,
    input  rd_tag_t                      i_pick_tag,
    input  logic                         i_hold,
    output logic                         o_idle,
    output logic                         o_end,
    output rd_tag_t                      o_end_tag,
    input  qid_t                         i_pick_qid,
    input  logic      [     BURST_W-1:0] i_pick_burst,
    input  dram_blk_t                    i_tag_blk        [MAX_READ_TAGS],
    output logic                         o_start,
    // stores
    output logic                         o_hdr_rd_valid,
    output rd_tag_t                      o_hdr_rd_tag,
    input  logic      [       HDR_W-1:0] i_hdr_rdata,
    output logic                         o_landed_rd_valid,
    output logic      [TAG_W+BEAT_W-1:0] o_landed_rd_addr,
    input  landed_t                      i_landed_rdata,
    // outputs
    output logic                         o_lnk_valid,
    input  logic                         i_lnk_ready,
    output pair_t                        o_lnk_pair,
    output pair_t                        o_lnk_next,
    output logic                         o_lnk_empty,
    output logic                         o_rfa_valid,
    input  logic                         i_rfa_ready,
    output qm_enq_t                      o_rfa,
    output logic                         o_rff_valid,
    input  logic                         i_rff_ready,
    output cell_id_t                     o_rff_cell,
    output logic                         o_rfe_valid,
    input  logic                         i_rfe_ready,
    output rf_evt_t                      o_rfe,
    output logic                         o_done_valid,
    input  logic                         i_done_ready,
    output done_t                        o_done,
    output logic                         o_free_valid,
    input  logic                         i_free_ready,
    output dram_blk_t                    o_free_blk,
    output logic                         o_blk_done_valid,
    output qid_t                         o_blk_done_qid,
    output logic      [  NUM_QUEUES-1:0] o_open,
    // abandon: the open packet and append count of a queue are handed over and cleared
    input  logic                         i_ab_valid,
    input  qid_t                         i_ab_qid,
    output cstate_t                      o_ab_state
);

  logic show_commit;
  logic commit_lock_r;
  logic start;

  localparam int unsigned OUT_DEPTH = 4;
  // appends wait for the commit of their burst, so a whole burst of them must fit
  localparam int unsigned RFA_DEPTH = DRAM_BURST_BEATS;
  localparam int unsigned RFA_CNT_W = $clog2(RFA_DEPTH + 1) + 1;

  typedef enum logic [2:0] {
    C_IDLE,
    C_LOAD,
    C_SLOT,
    C_END
  } commit_state_e;

  commit_state_e state_r;
  logic cs_bypass_r;
  rd_tag_t tag_r;
  qid_t qid_r;
  logic [BURST_W-1:0] burst_r;
  logic [BEAT_W-1:0] beat_r;
  logic [4:0] count_r;
  logic ahead_valid_r;
  dram_blk_t ahead_blk_r;
  logic [BURST_ENTRIES_W-1:0] entries_r;
  cstate_t cs_r;
  cstate_t cs_nxt;
  cstate_t cs_rdata;
  logic [3:0] landed_cnt_r;
  logic [3:0] freed_cnt_r;
  logic [3:0] pkts_r;
  logic eop_seen_r;
  logic [DRAM_BURST_BEATS-1:0] class_same;
  logic class_later;
  logic [3:0] class_cells;
  logic [NUM_QUEUES-1:0] open_r;

  logic [HDR_REST_W-1:0] rest_rdata;
  logic rest_we;
  logic [BLOCK_BURSTS-2:0][BURST_ENTRIES_W-1:0] rest_entries;
  logic [BURST_ENTRIES_W-1:0] rest_pick;
  logic [SLOT_ENTRY_W-1:0] entry;
  logic slot_valid;
  logic entry_eop;
  logic [5:0] entry_last;
  logic entry_mark;
  logic entry_err;
  iclass_t entry_iclass;
  cell_id_t cell_id;
  logic complete;
  pair_t pair;
  pair_t head;
  logic pkt_err;
  pkt_cells_t pkt_cells;
  logic stall;
  logic slot_go;
  logic class_push;
  rf_evt_t class_evt;

  // output queues
  logic lnk_push;
  logic lnk_full;
  logic rfa_push;
  logic rfa_full;
  qm_enq_t rfa_data;
  logic rff_push;
  logic rff_full;
  logic rfe_push;
  logic cls_push;
  logic cls_full;
  logic cls_empty;
  logic cls_pop;
  rf_evt_t cls_head;
  logic rfe_pop;
  rf_evt_t rfe_head;
  logic rfe_full;
  rf_evt_t rfe_data;
  logic done_push;
  logic done_full;
  done_t done_data;
  logic free_push;
  logic free_full;
  logic end_room;
  logic cs_we;
  qid_t cs_waddr;
  cstate_t cs_wdata;
  logic lnk_empty;
  logic init_r;
  qid_t init_qid_r;
  logic rfa_empty;
  logic [RFA_CNT_W-1:0] rfa_allowed_r;
  logic rfa_hold_r;
  logic rff_empty;
  logic rfe_empty;
  logic done_empty;
  logic free_empty;

  assign o_idle = (state_r == C_IDLE) && !init_r;
  // the next burst starts in the last cycle of this one, never the burst being closed
  assign start = i_pick_valid && !i_hold && !init_r && ((state_r == C_IDLE)
      || ((state_r == C_END) && end_room && (i_pick_tag != tag_r)));
  assign o_start = start;
  assign o_hdr_rd_valid = start && (i_pick_burst == '0);
  assign o_hdr_rd_tag = i_pick_tag;

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH($bits(cstate_t))
  ) u_cstate_ram (
      .i_clk  (i_clk),
      .i_re   (start || i_ab_valid),
      .i_raddr(i_ab_valid ? i_ab_qid : i_pick_qid),
      .o_rdata(cs_rdata),
      .i_we   (cs_we),
      .i_waddr(cs_waddr),
      .i_wdata(cs_wdata)
  );

  assign o_ab_state = cs_rdata;

  // COUNT and the entries of bursts 1 to 3, copied at the commit of burst 0 so that its tag is
  // free from then on. A queue commits in order, so one block per queue is between the two.
  assign rest_we = (state_r == C_LOAD) && (burst_r == '0);
  assign rest_entries = rest_rdata[HDR_REST_W-1:COUNT_W];

  // entries of bursts 1 to 3
  always_comb begin
    case (burst_r)
      2'd1: rest_pick = rest_entries[0];
      2'd2: rest_pick = rest_entries[1];
      default: rest_pick = rest_entries[2];
    endcase
  end

  sht_ram_1r1w #(
      .DEPTH      (NUM_QUEUES),
      .WIDTH      (HDR_REST_W),
      .WRITE_AHEAD(1'b1)
  ) u_rest_ram (
      .i_clk  (i_clk),
      .i_re   (start && (i_pick_burst != '0)),
      .i_raddr(i_pick_qid),
      .o_rdata(rest_rdata),
      .i_we   (rest_we),
      .i_waddr(qid_r),
      .i_wdata({i_hdr_rdata[HDR_W-1:17+BURST_ENTRIES_W], i_hdr_rdata[COUNT_W-1:0]})
  );

  always_comb begin
    entry = entries_r[beat_r*SLOT_ENTRY_W+:SLOT_ENTRY_W];
    entry_eop = entry[0];
    entry_last = entry[6:1];
    entry_mark = entry[7];
    entry_err = entry[8];
    entry_iclass = entry[14:9];
    slot_valid = ({burst_r, beat_r} <= count_r);
    cell_id = i_landed_rdata.id;
  end

  // pairs are consecutive cells of a packet, and a pair links to the next once that one is known
  always_comb begin
    cs_nxt = cs_r;
    complete = 1'b0;
    pair = '0;
    head = cs_r.head;
    pkt_cells = cs_r.cells + 1'b1;
    pkt_err = cs_r.err || entry_err || i_landed_rdata.err;
    if (cs_r.pend_valid) begin
      complete = 1'b1;
      pair = '{two: 1'b1, c1: cell_id, c0: cs_r.pend};
    end else if (entry_eop) begin
      complete = 1'b1;
      pair = '{two: 1'b0, c1: '0, c0: cell_id};
    end
    if (complete && !cs_r.prev_valid) begin
      head = pair;
    end
    cs_nxt.open  = 1'b1;
    cs_nxt.cells = pkt_cells;
    cs_nxt.err   = pkt_err;
    cs_nxt.head  = head;
    if (complete) begin
      cs_nxt.prev = pair;
      cs_nxt.prev_valid = 1'b1;
      cs_nxt.pend_valid = 1'b0;
    end else begin
      cs_nxt.pend = cell_id;
      cs_nxt.pend_valid = 1'b1;
    end
    if (entry_eop) begin
      cs_nxt = '0;
      cs_nxt.appended = cs_r.appended + 1'b1;
    end
  end

  always_comb begin
    rfa_data = '0;
    rfa_data.qid = qid_r;
    rfa_data.spill = 1'b0;
    rfa_data.desc.head = head;
    rfa_data.desc.bytes = pkt_bytes_t'({pkt_cells - 1'b1, 6'd0})
        + ((entry_last == '0) ? pkt_bytes_t'(CELL_BYTES) : pkt_bytes_t'(entry_last));
    rfa_data.desc.cells = pkt_cells;
    rfa_data.desc.iclass = entry_iclass;
    rfa_data.desc.pool = '0;
    rfa_data.desc.charge = CHG_REFILL;
    rfa_data.desc.lossless = 1'b0;
    rfa_data.desc.mark = entry_mark;
    rfa_data.desc.err = pkt_err;
    rfa_data.desc.mcast = 1'b0;
    rfa_data.desc.class_last = 1'b0;
  end

  assign stall   = lnk_full || rfa_full || rff_full || cls_full;
  assign slot_go = (state_r == C_SLOT) && !stall;
  // one release per class of the burst, sent at its last slot with the cells of all its slots
  always_comb begin
    class_later = 1'b0;
    class_cells = '0;
    for (int b = 0; b < DRAM_BURST_BEATS; b++) begin
      class_same[b] = ((burst_r != '0) || (b != 0)) && ({burst_r, BEAT_W'(b)} <= count_r)
          && (entries_r[b*SLOT_ENTRY_W+9+:ICLASS_W] == entry_iclass);
      class_cells = class_cells + 4'(class_same[b]);
      if (class_same[b] && (BEAT_W'(b) > beat_r)) begin
        class_later = 1'b1;
      end
    end
  end

  assign class_push = slot_go && slot_valid && !class_later;
  assign class_evt = '{
          kind: RFE_CLASS,
          qid: qid_r,
          iclass: entry_iclass,
          cells: '0,
          landed: burst_cells_t'(class_cells),
          pkts: '0,
          loan: 1'b0,
          big: '0
      };

  assign lnk_push = slot_go && slot_valid && complete && cs_r.prev_valid;
  assign rfa_push = slot_go && slot_valid && entry_eop;
  assign rff_push = slot_go && !slot_valid;

  assign end_room = !cls_full && !rfe_full && !done_full && !free_full;
  assign done_push = (state_r == C_END) && end_room;
  assign free_push = done_push && (burst_r == 2'd3);

  // class releases queue apart from the commit events
  assign cls_push = class_push;
  assign rfe_push = done_push;

  always_comb begin
    rfe_data = '{
        kind: RFE_COMMIT,
        qid: qid_r,
        iclass: '0,
        cells: burst_cells_t'(freed_cnt_r),
        landed: burst_cells_t'(landed_cnt_r),
        pkts: burst_cells_t'(pkts_r),
        loan: 1'b0,
        big: '0
    };
  end

  // the open packet of the queue is written back at the end of the burst or cleared on abandon
  assign cs_we = init_r || done_push || i_ab_valid;
  assign cs_waddr = init_r ? init_qid_r : i_ab_valid ? i_ab_qid : qid_r;
  assign cs_wdata = (init_r || i_ab_valid) ? '0 : cs_r;

  // clear of the open packets after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_qid_r <= '0;
    end else if (init_r) begin
      init_qid_r <= init_qid_r + 1'b1;
      init_r <= (init_qid_r != qid_t'(NUM_QUEUES - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
      open_r  <= '0;
    end else begin
      case (state_r)
        C_IDLE: begin
          if (start) begin
            state_r <= C_LOAD;
          end
        end
        C_LOAD:  state_r <= C_SLOT;
        C_SLOT: begin
          if (slot_go && beat_r == '1) begin
            state_r <= C_END;
          end
        end
        C_END: begin
          if (end_room) begin
            state_r <= start ? C_LOAD : C_IDLE;
          end
        end
        default: state_r <= C_IDLE;
      endcase
      if (done_push) begin
        open_r[qid_r] <= cs_r.open;
      end
      if (i_ab_valid) begin
        open_r[i_ab_qid] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      cs_bypass_r <= (state_r == C_END) && (i_pick_qid == qid_r);
      tag_r <= i_pick_tag;
      qid_r <= i_pick_qid;
      burst_r <= i_pick_burst;
    end
    if (state_r == C_LOAD) begin
      ahead_valid_r <= i_hdr_rdata[5] && (burst_r == '0);
      ahead_blk_r   <= i_hdr_rdata[25:6];
      if (burst_r == '0) begin
        count_r   <= i_hdr_rdata[COUNT_W-1:0];
        entries_r <= i_hdr_rdata[17+:BURST_ENTRIES_W];
      end else begin
        count_r   <= rest_rdata[COUNT_W-1:0];
        entries_r <= rest_pick;
      end
      cs_r <= cs_bypass_r ? cs_r : cs_rdata;
      beat_r <= (burst_r == '0) ? BEAT_W'(1) : '0;
      landed_cnt_r <= '0;
      freed_cnt_r <= '0;
      pkts_r <= '0;
      eop_seen_r <= 1'b0;
    end
    if (slot_go) begin
      beat_r <= beat_r + 1'b1;
      if (slot_valid) begin
        cs_r <= cs_nxt;
        landed_cnt_r <= landed_cnt_r + 1'b1;
        if (entry_eop) begin
          pkts_r <= pkts_r + 1'b1;
          eop_seen_r <= 1'b1;
        end
      end else begin
        freed_cnt_r <= freed_cnt_r + 1'b1;
      end
    end
  end

  // landed cells read one ahead of the slot in work
  assign o_landed_rd_valid = (state_r == C_LOAD) || (slot_go && beat_r != '1);
  assign o_landed_rd_addr = (state_r == C_LOAD)
      ? {tag_r, ((burst_r == '0) ? BEAT_W'(1) : BEAT_W'(0))} : {tag_r, beat_r + 1'b1};

  assign o_end = done_push;
  assign o_end_tag = tag_r;
  assign o_blk_done_valid = free_push;
  assign o_blk_done_qid = qid_r;
  assign o_open = open_r;

  sht_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(2 * $bits(pair_t))
  ) u_lnk_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (lnk_push),
      .i_data ({cs_r.prev, pair}),
      .o_full (lnk_full),
      .i_pop  (o_lnk_valid && i_lnk_ready),
      .o_data ({o_lnk_pair, o_lnk_next}),
      .o_empty(lnk_empty),
      .o_count()
  );

  sht_fifo #(
      .DEPTH(RFA_DEPTH),
      .WIDTH($bits(qm_enq_t))
  ) u_rfa_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rfa_push),
      .i_data (rfa_data),
      .o_full (rfa_full),
      .i_pop  (o_rfa_valid && i_rfa_ready),
      .o_data (o_rfa),
      .o_empty(rfa_empty),
      .o_count()
  );

  sht_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(CELL_W)
  ) u_rff_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rff_push),
      .i_data (cell_id),
      .o_full (rff_full),
      .i_pop  (o_rff_valid && i_rff_ready),
      .o_data (o_rff_cell),
      .o_empty(rff_empty),
      .o_count()
  );

  sht_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(rf_evt_t))
  ) u_cls_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cls_push),
      .i_data (class_evt),
      .o_full (cls_full),
      .i_pop  (cls_pop),
      .o_data (cls_head),
      .o_empty(cls_empty),
      .o_count()
  );

  sht_fifo #(
      .DEPTH(2),
      .WIDTH($bits(rf_evt_t))
  ) u_rfe_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rfe_push),
      .i_data (rfe_data),
      .o_full (rfe_full),
      .i_pop  (rfe_pop),
      .o_data (rfe_head),
      .o_empty(rfe_empty),
      .o_count()
  );

  assign done_data = '{
          qid: qid_r,
          tag: tag_r,
          burst: burst_r,
          cells: (burst_r == '0) ? 4'd7 : 4'd8,
          ahead_valid: ahead_valid_r,
          ahead_blk: ahead_blk_r,
          eop_seen: eop_seen_r,
          open_after: cs_r.open
      };

  sht_fifo #(
      .DEPTH(2),
      .WIDTH($bits(done_t))
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (done_push),
      .i_data (done_data),
      .o_full (done_full),
      .i_pop  (o_done_valid && i_done_ready),
      .o_data (o_done),
      .o_empty(done_empty),
      .o_count()
  );

  sht_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(DRAM_BLK_W)
  ) u_free_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (free_push),
      .i_data (i_tag_blk[tag_r]),
      .o_full (free_full),
      .i_pop  (o_free_valid && i_free_ready),
      .o_data (o_free_blk),
      .o_empty(free_empty),
      .o_count()
  );

  assign o_lnk_valid = !lnk_empty;
  // an append waits for the links of its packet, which were queued before it
  // and for admission to take its commit, whose descriptor count must be in before the launch
  // Once shown, an append stays up while links of later packets queue behind it.
  assign o_rfa_valid = !rfa_empty && (lnk_empty || rfa_hold_r) && (rfa_allowed_r != '0);
  assign o_rff_valid = !rff_empty;
  // a commit event shown and not taken keeps the port ahead of later class events
  assign show_commit = !rfe_empty && (cls_empty || commit_lock_r);
  assign o_rfe_valid = !cls_empty || !rfe_empty;
  assign o_rfe = show_commit ? rfe_head : cls_head;
  assign cls_pop = !show_commit && !cls_empty && i_rfe_ready;
  assign rfe_pop = show_commit && i_rfe_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_lock_r <= 1'b0;
    end else begin
      commit_lock_r <= show_commit && !i_rfe_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfa_hold_r <= 1'b0;
    end else begin
      rfa_hold_r <= o_rfa_valid && !i_rfa_ready;
    end
  end

  // appends whose commit admission has taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfa_allowed_r <= '0;
    end else begin
      rfa_allowed_r <= rfa_allowed_r + (rfe_pop ? RFA_CNT_W'(rfe_head.pkts) : '0)
          - RFA_CNT_W'(o_rfa_valid && i_rfa_ready);
    end
  end
  assign o_done_valid = !done_empty;
  assign o_free_valid = !free_empty;
  assign o_lnk_empty  = lnk_empty && rfa_empty && rff_empty && cls_empty && rfe_empty && done_empty;

`ifndef SYNTHESIS
  a_ab_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ab_valid |-> state_r == C_IDLE)
  else $error("sht_refill_commit: abandon during a commit");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == C_SLOT |-> count_r != '0)
  else $error("sht_refill_commit: block header with COUNT 0");
  a_append_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rfa_allowed_r <= RFA_CNT_W'(RFA_DEPTH))
  else $error("sht_refill_commit: more appends released than queued");
  a_rfa_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_rfa_valid && !i_rfa_ready) |=> o_rfa_valid && $stable(
      o_rfa
  ))
  else $error("sht_refill_commit: append dropped or changed while waiting");
  a_class_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) class_push |-> class_cells != '0);
  // bursts 1 to 3 read the copy their own block's burst 0 made
  dram_blk_t rest_blk_r[NUM_QUEUES];
  logic [HDR_REST_W-1:0] rest_word_r[NUM_QUEUES];
  always_ff @(posedge i_clk) begin
    if (rest_we) begin
      rest_blk_r[qid_r]  <= i_tag_blk[tag_r];
      rest_word_r[qid_r] <= {i_hdr_rdata[HDR_W-1:17+BURST_ENTRIES_W], i_hdr_rdata[COUNT_W-1:0]};
    end
  end
  a_rest_own_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == C_LOAD && burst_r != '0)
      |-> rest_blk_r[qid_r] == i_tag_blk[tag_r] && rest_rdata == rest_word_r[qid_r])
  else
    $error(
        "sht_refill_commit: burst %0d of queue %0d read the header of another block", burst_r, qid_r
    );
`endif

endmodule
