module sht_refill_land
  import sht_pkg::*;
  import sht_refill_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic      [   AXI_ADDR_W-1:0] i_dram_base,
    // bursts issued
    input  logic                          i_issue_valid,
    // the tag, block and burst of an issued burst
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                        i_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    // tag table
    input  logic      [      BURST_W-1:0] i_tag_burst        [MAX_READ_TAGS],
    input  dram_blk_t                     i_tag_blk          [MAX_READ_TAGS],
    input  qid_t                          i_tag_qid          [MAX_READ_TAGS],
    input  logic      [MAX_READ_TAGS-1:0] i_tag_flushed,
    input  logic      [MAX_READ_TAGS-1:0] i_tag_cancel,
    // read channels
    output logic                          o_ar_valid,
    input  logic                          i_ar_ready,
    output logic      [     AXI_ID_W-1:0] o_ar_id,
    output logic      [   AXI_ADDR_W-1:0] o_ar_addr,
    output logic                          o_ar_room,
    input  logic                          i_r_valid,
    output logic                          o_r_ready,
    // IDs from 64 reach only the assertion on the ID range
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [     AXI_ID_W-1:0] i_r_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [   AXI_DATA_W-1:0] i_r_data,
    input  logic      [              1:0] i_r_resp,
    input  logic                          i_r_last,
    // cell buffer
    output logic                          o_rfw_valid,
    input  logic                          i_rfw_ready,
    output logic      [  CELL_DATA_W-1:0] o_rfw_data,
    output cell_id_t                      o_rfw_mate,
    output logic                          o_rfw_mate_valid,
    input  cell_id_t                      i_rfw_cell,
    // landed cells of flushed tags, to be freed
    output logic                          o_drop_valid,
    input  logic                          i_drop_ready,
    output cell_id_t                      o_drop_cell,
    // tag table updates
    output logic                          o_pop_done,
    output rd_tag_t                       o_pop_done_tag,
    output logic                          o_hdr_ok,
    output logic                          o_cell_done,
    output logic                          o_landed,
    output rd_tag_t                       o_landed_tag,
    output logic      [       BEAT_W-1:0] o_landed_beat,
    output logic                          o_retry,
    output rd_tag_t                       o_retry_tag,
    output logic      [MAX_READ_TAGS-1:0] o_retry_pend,
    // header and landed cell stores, read by commit
    input  logic                          i_hdr_rd_valid,
    input  rd_tag_t                       i_hdr_rd_tag,
    output logic      [        HDR_W-1:0] o_hdr_rdata,
    input  logic                          i_landed_rd_valid,
    input  logic      [ TAG_W+BEAT_W-1:0] i_landed_rd_addr,
    output landed_t                       o_landed_rdata,
    // status
    output logic                          o_abandon_req_valid,
    output qid_t                          o_abandon_req_qid,
    output logic                          o_rresp_err
);

  localparam int unsigned AR_DEPTH = 4;
  localparam int unsigned LAND_DEPTH = 4;
  localparam int unsigned DROP_DEPTH = 4;
  localparam int unsigned AR_W = TAG_W + DRAM_BLK_W + BURST_W;

  typedef struct packed {
    rd_tag_t tag;
    dram_blk_t blk;
    logic [BURST_W-1:0] burst;
  } ar_req_t;

  // room in these queues is kept by construction, so only assertions read the full flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic ar_full;
  logic land_full;
  logic drop_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // read address queue and retries
  ar_req_t ar_head;
  logic ar_empty;
  logic [$clog2(AR_DEPTH+1)-1:0] ar_count;
  logic ar_pop;
  logic [MAX_READ_TAGS-1:0] retry_pend_r;
  logic retry_any;
  rd_tag_t retry_tag;
  logic ar_out_valid_r;
  logic [AXI_ID_W-1:0] ar_out_id_r;
  logic [AXI_ADDR_W-1:0] ar_out_addr_r;
  logic ar_load;
  ar_req_t ar_next;
  logic ar_next_retry;

  // receive state per tag
  logic [BEAT_W-1:0] rx_beat_r[MAX_READ_TAGS];
  logic [MAX_READ_TAGS-1:0] rx_retry_r;
  logic [MAX_READ_TAGS-1:0] hdr_fail_r;
  logic [MAX_READ_TAGS-1:0] err_seen_r;
  logic r_fire;
  rd_tag_t r_tag;
  logic [BEAT_W-1:0] r_beat;
  logic r_is_hdr;
  logic r_err;
  logic r_live;
  land_t r_entry;
  logic r_ready_r;

  // landing queue
  land_t land_head;
  logic land_empty;
  logic [$clog2(LAND_DEPTH+1)-1:0] land_count;
  logic land_pop;
  logic head_flushed;
  logic rfw_fire;
  logic rfw_fire_r;
  rd_tag_t rfw_tag_r;
  logic [BEAT_W-1:0] rfw_beat_r;
  logic rfw_err_r;
  logic rfw_load;
  logic out_valid_r;
  logic [CELL_DATA_W-1:0] out_data_r;
  rd_tag_t out_tag_r;
  logic [BEAT_W-1:0] out_beat_r;
  logic out_err_r;
  logic out_mate_valid_r;
  cell_id_t out_mate_r;
  logic out_mate_late;
  logic load_mate_valid;
  cell_id_t load_mate;

  // pair-mate guess: the cell before it in the same burst
  logic [MAX_READ_TAGS-1:0] mate_valid_r;
  cell_id_t mate_cell_r[MAX_READ_TAGS];
  logic [BEAT_W-1:0] mate_beat_r[MAX_READ_TAGS];

  logic drop_empty;
  logic [$clog2(DROP_DEPTH+1)-1:0] drop_count;
  logic drop_push;

  // read address: a retry goes ahead of new bursts
  sht_fifo #(
      .DEPTH(AR_DEPTH),
      .WIDTH(AR_W)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_issue_valid),
      .i_data ({i_issue.tag, i_issue.blk, i_issue.burst}),
      .o_full (ar_full),
      .i_pop  (ar_pop),
      .o_data (ar_head),
      .o_empty(ar_empty),
      .o_count(ar_count)
  );

  assign o_ar_room = (ar_count < ($clog2(AR_DEPTH + 1))'(AR_DEPTH - 1));

  always_comb begin
    retry_any = |retry_pend_r;
    retry_tag = '0;
    for (int t = MAX_READ_TAGS - 1; t >= 0; t--) begin
      if (retry_pend_r[t]) begin
        retry_tag = rd_tag_t'(t);
      end
    end
  end

  assign ar_load = !ar_out_valid_r || i_ar_ready;
  assign ar_next_retry = retry_any;
  assign ar_next = retry_any ? '{tag: retry_tag, blk: i_tag_blk[retry_tag], burst: '0} : ar_head;
  assign ar_pop = ar_load && !retry_any && !ar_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_out_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_out_valid_r <= retry_any || !ar_empty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_out_id_r   <= AXI_ID_W'(ar_next.tag);
      ar_out_addr_r <= i_dram_base + AXI_ADDR_W'({ar_next.blk, ar_next.burst, 9'd0});
    end
  end

  assign o_ar_valid = ar_out_valid_r;
  assign o_ar_id = ar_out_id_r;
  assign o_ar_addr = ar_out_addr_r;

  // receive: the first beat of burst 0 is the header
  assign o_r_ready = r_ready_r;
  assign r_fire = i_r_valid && r_ready_r;
  assign r_tag = rd_tag_t'(i_r_id);
  assign r_beat = rx_beat_r[r_tag];
  assign r_is_hdr = (i_tag_burst[r_tag] == '0) && (r_beat == '0);
  assign r_err = (i_r_resp != 2'b00);

  // A header that fails again asks once for the abandon of its segment. A read of a segment
  // already withdrawn, or of the one whose request leaves in this cycle, is lost like any read in
  // flight.
  assign r_live = !i_tag_flushed[r_tag] && !i_tag_cancel[r_tag]
      && !(o_abandon_req_valid && (o_abandon_req_qid == i_tag_qid[r_tag]));

  always_comb begin
    r_entry.data = i_r_data;
    r_entry.tag  = r_tag;
    r_entry.beat = r_beat;
    r_entry.err  = r_err;
    if (i_tag_flushed[r_tag]) begin
      r_entry.kind = LAND_DROP;
    end else if (r_is_hdr) begin
      r_entry.kind = r_err ? LAND_DROP : LAND_HDR;
    end else begin
      r_entry.kind = rx_retry_r[r_tag] ? LAND_DROP : LAND_CELL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_retry_r <= '0;
      hdr_fail_r <= '0;
      err_seen_r <= '0;
      retry_pend_r <= '0;
      o_rresp_err <= 1'b0;
      o_abandon_req_valid <= 1'b0;
      for (int t = 0; t < MAX_READ_TAGS; t++) begin
        rx_beat_r[t] <= '0;
      end
    end else begin
      o_rresp_err <= 1'b0;
      o_abandon_req_valid <= 1'b0;
      if (i_issue_valid) begin
        rx_beat_r[i_issue.tag]  <= '0;
        rx_retry_r[i_issue.tag] <= 1'b0;
        hdr_fail_r[i_issue.tag] <= 1'b0;
        err_seen_r[i_issue.tag] <= 1'b0;
      end
      retry_pend_r <= retry_pend_r & ~i_tag_flushed
          & ~((ar_load && ar_next_retry) ? (MAX_READ_TAGS'(1) << retry_tag) : '0);
      if (r_fire) begin
        rx_beat_r[r_tag] <= r_beat + 1'b1;
        if (r_err && !err_seen_r[r_tag]) begin
          o_rresp_err <= 1'b1;
          err_seen_r[r_tag] <= 1'b1;
        end
        if (i_r_last) begin
          rx_beat_r[r_tag]  <= '0;
          err_seen_r[r_tag] <= 1'b0;
          rx_retry_r[r_tag] <= hdr_fail_r[r_tag] && !rx_retry_r[r_tag];
        end
        if (r_is_hdr && r_err && !i_tag_flushed[r_tag]) begin
          if (!hdr_fail_r[r_tag]) begin
            hdr_fail_r[r_tag]   <= 1'b1;
            retry_pend_r[r_tag] <= 1'b1;
          end else if (r_live) begin
            o_abandon_req_valid <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_abandon_req_qid <= i_tag_qid[r_tag];
  end

  assign o_retry_pend = retry_pend_r;
  assign o_retry = ar_load && retry_any;
  assign o_retry_tag = retry_tag;

  sht_fifo #(
      .DEPTH(LAND_DEPTH),
      .WIDTH($bits(land_t))
  ) u_land_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (r_fire),
      .i_data (r_entry),
      .o_full (land_full),
      .i_pop  (land_pop),
      .o_data (land_head),
      .o_empty(land_empty),
      .o_count(land_count)
  );

  // ready for the next cycle only with room left after this one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_ready_r <= 1'b0;
    end else begin
      r_ready_r <= (32'(land_count) + 32'(r_fire) - 32'(land_pop)) < LAND_DEPTH;
    end
  end

  // landing: headers to their store, cells to the buffer, the rest dropped
  assign head_flushed = i_tag_flushed[land_head.tag];
  // cells wait in a register towards the buffer, and a new one waits while flushed cells queue up
  assign rfw_load = !land_empty && (land_head.kind == LAND_CELL) && (!out_valid_r || rfw_fire)
      && (drop_count < 2);
  assign land_pop = !land_empty && ((land_head.kind != LAND_CELL) || rfw_load);
  assign o_rfw_valid = out_valid_r;
  assign o_rfw_data = out_data_r;
  assign rfw_fire = out_valid_r && i_rfw_ready;

  // a guessed pair starts on an odd slot, so an even beat follows its mate
  always_comb begin
    load_mate_valid = 1'b0;
    load_mate = mate_cell_r[land_head.tag];
    if (!land_head.beat[0] && (land_head.beat != '0)) begin
      if (rfw_fire_r && (rfw_tag_r == land_head.tag) && (rfw_beat_r + 1'b1 == land_head.beat)) begin
        load_mate_valid = 1'b1;
        load_mate = i_rfw_cell;
      end else if (mate_valid_r[land_head.tag]
          && (mate_beat_r[land_head.tag] + 1'b1 == land_head.beat)) begin
        load_mate_valid = 1'b1;
      end
    end
  end

  // the mate sent just before is known only once its cell comes back
  assign out_mate_late = !out_beat_r[0] && (out_beat_r != '0) && rfw_fire_r
      && (rfw_tag_r == out_tag_r) && (rfw_beat_r + 1'b1 == out_beat_r);
  assign o_rfw_mate_valid = out_mate_valid_r || out_mate_late;
  assign o_rfw_mate = out_mate_late ? i_rfw_cell : out_mate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (rfw_load) begin
      out_valid_r <= 1'b1;
    end else if (rfw_fire) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rfw_load) begin
      out_data_r <= land_head.data[CELL_DATA_W-1:0];
      out_tag_r <= land_head.tag;
      out_beat_r <= land_head.beat;
      out_err_r <= land_head.err;
      out_mate_valid_r <= load_mate_valid;
      out_mate_r <= load_mate;
    end else if (out_mate_late) begin
      out_mate_valid_r <= 1'b1;
      out_mate_r <= i_rfw_cell;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rfw_fire_r   <= 1'b0;
      mate_valid_r <= '0;
    end else begin
      rfw_fire_r <= rfw_fire;
      if (i_issue_valid) begin
        mate_valid_r[i_issue.tag] <= 1'b0;
      end
      if (rfw_fire_r) begin
        mate_valid_r[rfw_tag_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rfw_fire) begin
      rfw_tag_r  <= out_tag_r;
      rfw_beat_r <= out_beat_r;
      rfw_err_r  <= out_err_r;
    end
    if (rfw_fire_r) begin
      mate_cell_r[rfw_tag_r] <= i_rfw_cell;
      mate_beat_r[rfw_tag_r] <= rfw_beat_r;
    end
  end

  sht_ram_1r1w #(
      .DEPTH(MAX_READ_TAGS),
      .WIDTH(HDR_W)
  ) u_hdr_ram (
      .i_clk  (i_clk),
      .i_re   (i_hdr_rd_valid),
      .i_raddr(i_hdr_rd_tag),
      .o_rdata(o_hdr_rdata),
      .i_we   (land_pop && land_head.kind == LAND_HDR && !head_flushed),
      .i_waddr(land_head.tag),
      .i_wdata(land_head.data[HDR_W-1:0])
  );

  // a cell of a tag flushed since it was sent goes straight back
  assign drop_push = rfw_fire_r && i_tag_flushed[rfw_tag_r];

  sht_ram_1r1w #(
      .DEPTH(MAX_READ_TAGS * DRAM_BURST_BEATS),
      .WIDTH($bits(landed_t))
  ) u_landed_ram (
      .i_clk  (i_clk),
      .i_re   (i_landed_rd_valid),
      .i_raddr(i_landed_rd_addr),
      .o_rdata(o_landed_rdata),
      .i_we   (rfw_fire_r && !drop_push),
      .i_waddr({rfw_tag_r, rfw_beat_r}),
      .i_wdata({rfw_err_r, i_rfw_cell})
  );

  sht_fifo #(
      .DEPTH(DROP_DEPTH),
      .WIDTH(CELL_W)
  ) u_drop_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (drop_push),
      .i_data (i_rfw_cell),
      .o_full (drop_full),
      .i_pop  (o_drop_valid && i_drop_ready),
      .o_data (o_drop_cell),
      .o_empty(drop_empty),
      .o_count(drop_count)
  );

  assign o_drop_valid = !drop_empty;

  // tag table updates
  assign o_pop_done = land_pop && land_head.kind != LAND_CELL;
  assign o_pop_done_tag = land_head.tag;
  assign o_cell_done = rfw_fire_r;
  assign o_hdr_ok = land_pop && land_head.kind == LAND_HDR && !head_flushed;
  assign o_landed = rfw_fire_r && !drop_push;
  assign o_landed_tag = rfw_tag_r;
  assign o_landed_beat = rfw_beat_r;

`ifndef SYNTHESIS
  a_r_ready_no_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> !land_full)
  else $error("sht_refill_land: beat taken with a full landing queue");
  a_issue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !ar_full)
  else $error("sht_refill_land: read address queue overflow");
  a_drop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_push |-> !drop_full)
  else $error("sht_refill_land: flushed cell lost");
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_ar_valid && !i_ar_ready) |=> o_ar_valid && $stable(
      o_ar_id
  ) && $stable(
      o_ar_addr
  ));
  a_r_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> i_r_id < AXI_ID_W'(MAX_READ_TAGS))
  else $error("sht_refill_land: read beat with ID %0d", i_r_id);
  logic r_withdrawn;
  assign r_withdrawn = i_tag_cancel[r_tag] || i_tag_flushed[r_tag];
  a_request_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abandon_req_valid |-> !$past(
      r_withdrawn
  ))
  else
    $error("sht_refill_land: abandon request for a withdrawn read of queue %0d", o_abandon_req_qid);
  a_last_on_eighth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> (i_r_last == (r_beat == '1)))
  else $error("sht_refill_land: RLAST off the eighth beat of tag %0d", r_tag);
`endif

endmodule
