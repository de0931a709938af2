module sht_refill_tags
  import sht_pkg::*;
  import sht_refill_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // bursts issued and committed
    input  logic                          i_issue_valid,
    input  issue_t                        i_issue,
    input  logic                          i_issue_cancel,
    input  logic                          i_commit_start,
    input  rd_tag_t                       i_commit_start_tag,
    input  logic                          i_commit_end,
    input  rd_tag_t                       i_commit_end_tag,
    // the tag of a commit applied on the issue side
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          i_done_valid,
    input  done_t                         i_done,
    /* verilator lint_on UNUSEDSIGNAL */
    // landing
    input  logic                          i_retry,
    input  rd_tag_t                       i_retry_tag,
    input  logic      [MAX_READ_TAGS-1:0] i_retry_pend,
    input  logic                          i_pop_done,
    input  rd_tag_t                       i_pop_done_tag,
    input  logic                          i_hdr_ok,
    input  logic                          i_cell_done,
    input  logic                          i_landed,
    input  rd_tag_t                       i_landed_tag,
    input  logic      [       BEAT_W-1:0] i_landed_beat,
    // abandon: withdraw the reads of a queue not yet on the bus
    input  logic      [   CANCEL_SRC-1:0] i_cancel,
    input  qid_t                          i_cancel_qid      [   CANCEL_SRC],
    input  logic                          i_ar_drop,
    input  rd_tag_t                       i_ar_drop_tag,
    output logic      [MAX_READ_TAGS-1:0] o_tag_cancel,
    // abandon: flush the tags of a queue, then walk their landed cells
    input  logic                          i_flush,
    input  qid_t                          i_flush_qid,
    input  logic                          i_walk_load,
    input  logic                          i_walk_clear,
    output logic                          o_walk_any,
    output rd_tag_t                       o_walk_tag,
    output logic      [       BEAT_W-1:0] o_walk_beat,
    output logic                          o_walk_more,
    // table
    output qid_t                          o_tag_qid         [MAX_READ_TAGS],
    output logic      [      BURST_W-1:0] o_tag_burst       [MAX_READ_TAGS],
    output dram_blk_t                     o_tag_blk         [MAX_READ_TAGS],
    output logic      [MAX_READ_TAGS-1:0] o_tag_flushed,
    output logic                          o_tag_free,
    output rd_tag_t                       o_tag_pick,
    // next burst to commit
    output logic                          o_pick_valid,
    output rd_tag_t                       o_pick_tag,
    output qid_t                          o_pick_qid,
    output logic      [      BURST_W-1:0] o_pick_burst
);

  localparam int unsigned NT = MAX_READ_TAGS;

  logic [NT-1:0] busy_r;
  qid_t tag_qid_r[NT];
  logic [BURST_W-1:0] tag_burst_r[NT];
  dram_blk_t tag_blk_r[NT];
  rd_tag_t next_tag_r[NT];
  logic [NT-1:0] next_valid_r;
  logic [NT-1:0] is_head_r;
  logic [4:0] beats_left_r[NT];
  logic [DRAM_BURST_BEATS-1:0] landed_r[NT];
  logic [NT-1:0] hdr_ok_r;
  logic [NT-1:0] flushed_r;
  logic [NT-1:0] cancel_r;
  logic [NT-1:0] committed_r;
  logic [NT-1:0] commit_ready;
  logic [NT-1:0] release_flushed;
  logic [NT-1:0] walk_mask;
  logic tag_free;
  rd_tag_t tag_pick;
  logic pick_valid;
  rd_tag_t pick_tag;
  logic walk_any;
  rd_tag_t walk_tag;
  logic [BEAT_W-1:0] walk_beat;
  logic pick_valid_r;
  rd_tag_t last_start_r;
  rd_tag_t pick_tag_r;
  qid_t pick_qid_r;
  logic [BURST_W-1:0] pick_burst_r;
  logic walk_any_r;
  rd_tag_t walk_tag_r;
  rd_tag_t walk_cur_r;
  logic [DRAM_BURST_BEATS-1:0] walk_bits_r;

  // free tags, lowest first
  always_comb begin
    tag_free = !(&busy_r);
    tag_pick = '0;
    for (int t = NT - 1; t >= 0; t--) begin
      if (!busy_r[t]) begin
        tag_pick = rd_tag_t'(t);
      end
    end
  end

  // a burst commits when it heads its queue and every beat has landed
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      commit_ready[t] = busy_r[t] && is_head_r[t] && !flushed_r[t] && !cancel_r[t] && !committed_r[t]
          && (beats_left_r[t] == '0) && !i_retry_pend[t] && ((tag_burst_r[t] != '0) || hdr_ok_r[t]);
      release_flushed[t] = busy_r[t] && flushed_r[t] && (beats_left_r[t] == '0) && !i_retry_pend[t]
          && (committed_r[t] || (landed_r[t] == '0));
      walk_mask[t] = busy_r[t] && flushed_r[t] && !committed_r[t] && (landed_r[t] != '0);
    end
    // round robin from the tag after the last start, so no ready burst waits for ever
    pick_valid = |commit_ready;
    pick_tag   = '0;
    walk_any   = |walk_mask;
    walk_tag   = '0;
    for (int t = NT - 1; t >= 0; t--) begin
      if (commit_ready[t]) begin
        pick_tag = rd_tag_t'(t);
      end
    end
    for (int t = NT - 1; t >= 0; t--) begin
      if (commit_ready[t] && (rd_tag_t'(t) > last_start_r)) begin
        pick_tag = rd_tag_t'(t);
      end
    end
    for (int t = NT - 1; t >= 0; t--) begin
      if (walk_mask[t]) begin
        walk_tag = rd_tag_t'(t);
      end
    end
    walk_beat = '0;
    for (int b = DRAM_BURST_BEATS - 1; b >= 0; b--) begin
      if (walk_bits_r[b]) begin
        walk_beat = BEAT_W'(b);
      end
    end
  end

  // The picks are a cycle old. A burst is marked when its commit starts, and the engine takes
  // no new pick in the cycle after a start, so a stale pick is never taken twice.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      walk_any_r   <= 1'b0;
    end else begin
      pick_valid_r <= pick_valid;
      walk_any_r   <= walk_any;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_tag_r   <= pick_tag;
    pick_qid_r   <= tag_qid_r[pick_tag];
    pick_burst_r <= tag_burst_r[pick_tag];
    walk_tag_r   <= walk_tag;
    if (i_walk_load) begin
      walk_cur_r  <= walk_tag_r;
      walk_bits_r <= landed_r[walk_tag_r];
    end else if (i_walk_clear) begin
      walk_bits_r[walk_beat] <= 1'b0;
    end
  end

  // tag table updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      next_valid_r <= '0;
      is_head_r <= '0;
      hdr_ok_r <= '0;
      flushed_r <= '0;
      cancel_r <= '0;
      committed_r <= '0;
      last_start_r <= '0;
      for (int t = 0; t < NT; t++) begin
        beats_left_r[t] <= '0;
        landed_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NT; t++) begin
        logic [4:0] beats;
        beats = beats_left_r[t];
        if (i_retry && i_retry_tag == rd_tag_t'(t)) begin
          beats = beats + 5'(DRAM_BURST_BEATS);
        end
        if (i_pop_done && i_pop_done_tag == rd_tag_t'(t)) begin
          beats = beats - 1'b1;
        end
        if (i_cell_done && i_landed_tag == rd_tag_t'(t)) begin
          beats = beats - 1'b1;
        end
        // a withdrawn read returns no beat
        if (i_ar_drop && i_ar_drop_tag == rd_tag_t'(t)) begin
          beats = beats - 5'(DRAM_BURST_BEATS);
        end
        for (int c = 0; c < CANCEL_SRC; c++) begin
          if (i_cancel[c] && busy_r[t] && tag_qid_r[t] == i_cancel_qid[c]) begin
            cancel_r[t] <= 1'b1;
          end
        end
        beats_left_r[t] <= beats;
        if (release_flushed[t]) begin
          busy_r[t] <= 1'b0;
        end
        if (i_flush && busy_r[t] && tag_qid_r[t] == i_flush_qid) begin
          flushed_r[t] <= 1'b1;
          is_head_r[t] <= 1'b0;
        end
      end
      if (i_hdr_ok) begin
        hdr_ok_r[i_pop_done_tag] <= 1'b1;
      end
      if (i_landed) begin
        landed_r[i_landed_tag][i_landed_beat] <= 1'b1;
      end
      if (i_walk_clear) begin
        landed_r[walk_cur_r][walk_beat] <= 1'b0;
      end
      // A successor already issued heads its queue at once. One issued later is handed the
      // head when the issue side applies the commit.
      if (i_commit_start) begin
        committed_r[i_commit_start_tag] <= 1'b1;
        last_start_r <= i_commit_start_tag;
      end
      if (i_commit_end) begin
        if (next_valid_r[i_commit_end_tag]) begin
          is_head_r[next_tag_r[i_commit_end_tag]] <= 1'b1;
        end
      end
      // A header's tag is freed at its own commit like any other, since commit keeps a copy of what
      // the later bursts of the block need. A tag held for a later burst could wait for one that
      // no free tag lets issue.
      if (i_done_valid) begin
        is_head_r[i_done.tag] <= 1'b0;
        busy_r[i_done.tag] <= 1'b0;
        if (next_valid_r[i_done.tag]) begin
          is_head_r[next_tag_r[i_done.tag]] <= 1'b1;
        end
      end
      if (i_issue_valid) begin
        busy_r[i_issue.tag] <= 1'b1;
        beats_left_r[i_issue.tag] <= 5'(DRAM_BURST_BEATS);
        landed_r[i_issue.tag] <= '0;
        hdr_ok_r[i_issue.tag] <= 1'b0;
        flushed_r[i_issue.tag] <= 1'b0;
        cancel_r[i_issue.tag] <= i_issue_cancel;
        committed_r[i_issue.tag] <= 1'b0;
        is_head_r[i_issue.tag] <= i_issue.head;
        next_valid_r[i_issue.tag] <= 1'b0;
        if (!i_issue.head) begin
          next_valid_r[i_issue.prev_tag] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      tag_qid_r[i_issue.tag]   <= i_issue.qid;
      tag_burst_r[i_issue.tag] <= i_issue.burst;
      tag_blk_r[i_issue.tag]   <= i_issue.blk;
      if (!i_issue.head) begin
        next_tag_r[i_issue.prev_tag] <= i_issue.tag;
      end
    end
  end

  assign o_tag_qid = tag_qid_r;
  assign o_tag_burst = tag_burst_r;
  assign o_tag_blk = tag_blk_r;
  assign o_tag_flushed = flushed_r;
  assign o_tag_cancel = cancel_r;
  assign o_tag_free = tag_free;
  assign o_tag_pick = tag_pick;
  assign o_pick_valid = pick_valid_r;
  assign o_pick_tag = pick_tag_r;
  assign o_pick_qid = pick_qid_r;
  assign o_pick_burst = pick_burst_r;
  assign o_walk_any = walk_any_r;
  assign o_walk_tag = walk_cur_r;
  assign o_walk_beat = walk_beat;
  assign o_walk_more = (walk_bits_r != '0);

`ifndef SYNTHESIS
  a_issue_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !busy_r[i_issue.tag])
  else $error("sht_refill_tags: issue on busy tag %0d", i_issue.tag);
  a_pop_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_done |-> (beats_left_r[i_pop_done_tag] != '0))
  else $error("sht_refill_tags: beat on tag %0d that expects none", i_pop_done_tag);
  a_cell_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cell_done |-> (beats_left_r[i_landed_tag] != '0))
  else $error("sht_refill_tags: cell on tag %0d that expects none", i_landed_tag);
  a_drop_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ar_drop |-> busy_r[i_ar_drop_tag] && cancel_r[i_ar_drop_tag]
      && (beats_left_r[i_ar_drop_tag] >= 5'(DRAM_BURST_BEATS)))
  else $error("sht_refill_tags: read withdrawn on tag %0d that was not cancelled", i_ar_drop_tag);
  a_commit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_end |-> busy_r[i_commit_end_tag] && is_head_r[i_commit_end_tag])
  else $error("sht_refill_tags: commit of tag %0d out of order", i_commit_end_tag);
  // Commits started and not yet applied: one in the engine, two queued, one being applied. Every
  // other busy tag waits only for its own beats and the commits before it in its queue.
  localparam int unsigned COMMIT_SPAN = 4;
  a_committed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      busy_r & committed_r
  ) <= COMMIT_SPAN)
  else $error("sht_refill_tags: %0d committed tags still held", $countones(busy_r & committed_r));
  a_done_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> busy_r[i_done.tag] && committed_r[i_done.tag] && !flushed_r[i_done.tag])
  else $error("sht_refill_tags: commit applied on tag %0d that has not committed", i_done.tag);
`endif

endmodule
