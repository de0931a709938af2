module sht_spill_write
  import sht_pkg::*;
  import sht_spill_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    // the region base is 2 KB aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_ADDR_W-1:0] i_dram_base,
    /* verilator lint_on UNUSEDSIGNAL */

    // staging buffers, two blocks of 32 slots
    input  logic                   i_stage_we,
    input  logic [       SLOT_W:0] i_stage_addr,
    input  logic [CELL_DATA_W-1:0] i_stage_data,
    output logic [            1:0] o_buffer_free,

    // finished block
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  blk_job_t i_job,
    // the job's queue waits for an abandon
    input  logic     i_job_stale,

    // abandoned queue, its blocks in flight are never reported
    input logic i_mark_valid,
    input qid_t i_mark_qid,

    // block written, with every earlier block
    output logic o_written_valid,
    input  logic i_written_ready,
    output qid_t o_written_qid,

    // first failed burst of a live segment
    output logic o_err_valid,
    output qid_t o_err_qid,
    output logic o_bresp_err,

    // axi write
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output logic [  AXI_ID_W-1:0] o_aw_id,
    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic                  o_w_last,
    input  logic                  i_b_valid,
    // the arbiter routes only ids 0 to 31 here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] i_b_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0] i_b_resp
);

  localparam int unsigned PTR_W = TRACK_W + 1;
  localparam int unsigned ID_N = MAX_WRITE_BURSTS;
  localparam int unsigned ID_W = $clog2(ID_N);
  localparam int unsigned WQ_DEPTH = 4;

  // block tracker, in hand-off order
  logic [TRACK_DEPTH-1:0] trk_stale_r;
  logic [TRACK_DEPTH-1:0] trk_stale_nxt;
  logic [TRACK_DEPTH-1:0] trk_skip_r;
  logic [TRACK_DEPTH-1:0] trk_skip_nxt;
  logic [TRACK_DEPTH-1:0][2:0] trk_bcnt_r;
  logic [TRACK_DEPTH-1:0][2:0] trk_bcnt_nxt;
  blk_job_t [TRACK_DEPTH-1:0] trk_job_r;

  logic [PTR_W-1:0] alloc_ptr_r;
  logic [PTR_W-1:0] aw_ptr_r;
  logic [PTR_W-1:0] w_ptr_r;
  logic [PTR_W-1:0] ret_ptr_r;
  logic [1:0] aw_burst_r;
  logic [SLOT_W-1:0] w_slot_r;

  logic [1:0] buf_busy_r;
  logic [1:0] buf_busy_nxt;

  logic job_fire;
  logic [TRACK_W-1:0] alloc_idx;
  logic [TRACK_W-1:0] aw_idx;
  logic [TRACK_W-1:0] w_idx;
  logic [TRACK_W-1:0] ret_idx;

  assign alloc_idx = alloc_ptr_r[TRACK_W-1:0];
  assign aw_idx = aw_ptr_r[TRACK_W-1:0];
  assign w_idx = w_ptr_r[TRACK_W-1:0];
  assign ret_idx = ret_ptr_r[TRACK_W-1:0];

  assign o_job_ready = (alloc_ptr_r - ret_ptr_r) != PTR_W'(TRACK_DEPTH);
  assign job_fire = i_job_valid && o_job_ready;
  assign o_buffer_free = ~buf_busy_r;

  // block address, formed at hand-off so the address channel only appends the burst
  localparam int unsigned BLK_ADDR_W = AXI_ADDR_W - 11;

  logic [TRACK_DEPTH-1:0][BLK_ADDR_W-1:0] trk_addr_r;
  logic [BLK_ADDR_W-1:0] dram_base_r;

  // The base is registered to keep the configuration off the adder's path. Firmware
  // changes it only while spill is off, so the cycle of delay is never seen.
  always_ff @(posedge i_clk) begin
    dram_base_r <= i_dram_base[AXI_ADDR_W-1:11];
  end

  always_ff @(posedge i_clk) begin
    if (job_fire) begin
      trk_job_r[alloc_idx]  <= i_job;
      trk_addr_r[alloc_idx] <= dram_base_r + BLK_ADDR_W'(i_job.blk);
    end
  end

  // staging ram
  logic w_re;
  logic [SLOT_W:0] w_raddr;
  logic [CELL_DATA_W-1:0] w_rdata;

  sht_ram_1r1w #(
      .DEPTH(2 * DRAM_BLOCK_SLOTS),
      .WIDTH(CELL_DATA_W)
  ) u_stage_ram (
      .i_clk  (i_clk),
      .i_re   (w_re),
      .i_raddr(w_raddr),
      .o_rdata(w_rdata),
      .i_we   (i_stage_we),
      .i_waddr(i_stage_addr),
      .i_wdata(i_stage_data)
  );

  // write ids
  logic [ID_N-1:0] id_busy_r;
  logic [ID_N-1:0] id_busy_nxt;
  logic [ID_N-1:0][TRACK_W-1:0] id_entry_r;
  logic id_found;
  logic [ID_W-1:0] id_free;

  always_comb begin
    id_found = 1'b0;
    id_free  = '0;
    for (int i = ID_N - 1; i >= 0; i--) begin
      if (!id_busy_r[i]) begin
        id_found = 1'b1;
        id_free  = ID_W'(i);
      end
    end
  end

  // address channel; a stale block with no burst issued is skipped and never written
  logic aw_load;
  logic aw_skip;
  logic aw_valid_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  assign aw_skip = (aw_ptr_r != alloc_ptr_r) && (aw_burst_r == '0) && trk_stale_r[aw_idx];
  assign aw_load = (aw_ptr_r != alloc_ptr_r) && !aw_skip && id_found && (!aw_valid_r || i_aw_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_ptr_r   <= '0;
      aw_burst_r <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_r <= 1'b1;
        aw_burst_r <= aw_burst_r + 1'b1;
        if (aw_burst_r == 2'd3) begin
          aw_ptr_r <= aw_ptr_r + 1'b1;
        end
      end else if (i_aw_ready) begin
        aw_valid_r <= 1'b0;
      end
      if (aw_skip) begin
        aw_ptr_r <= aw_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_id_r <= AXI_ID_W'(id_free);
      aw_addr_r <= {trk_addr_r[aw_idx], aw_burst_r, 9'd0};
      id_entry_r[id_free] <= aw_idx;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw_id = aw_id_r;
  assign o_aw_addr = aw_addr_r;

  // bursts whose address was taken and whose data has not started
  logic [ID_W:0] aw_credit_r;
  logic aw_taken;
  logic w_burst_start;

  assign aw_taken = aw_valid_r && i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_credit_r <= '0;
    end else begin
      aw_credit_r <= aw_credit_r + (ID_W + 1)'(aw_taken) - (ID_W + 1)'(w_burst_start);
    end
  end

  // data channel, a slot read ahead into a small queue
  logic wq_push_r;
  logic wq_zero_r;
  logic wq_last_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic wq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic wq_empty;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic [AXI_DATA_W:0] wq_out;
  logic w_fire;
  logic w_skip;

  // no later address can be taken before the skip is seen here, so no credit is taken by mistake
  assign w_skip = (w_ptr_r != alloc_ptr_r) && (w_slot_r == '0) && trk_skip_r[w_idx];
  assign w_burst_start = w_re && (w_slot_r[2:0] == 3'd0);
  assign w_re = (w_ptr_r != alloc_ptr_r) && !w_skip
      && ((w_slot_r[2:0] != 3'd0) || (aw_credit_r != '0))
      && ((32'(wq_count) + 32'(wq_push_r)) < WQ_DEPTH);
  assign w_raddr = {trk_job_r[w_idx].buffer, w_slot_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_push_r <= 1'b0;
      w_ptr_r   <= '0;
      w_slot_r  <= '0;
    end else begin
      wq_push_r <= w_re;
      if (w_re) begin
        w_slot_r <= w_slot_r + 1'b1;
        if (w_slot_r == SLOT_W'(DRAM_BLOCK_SLOTS - 1)) begin
          w_ptr_r <= w_ptr_r + 1'b1;
        end
      end
      if (w_skip) begin
        w_ptr_r <= w_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wq_zero_r <= w_slot_r > trk_job_r[w_idx].count;
    wq_last_r <= w_slot_r[2:0] == 3'd7;
  end

  sht_fifo #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(AXI_DATA_W + 1)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wq_push_r),
      .i_data ({wq_last_r, wq_zero_r ? {AXI_DATA_W{1'b0}} : w_rdata}),
      .o_full (wq_full),
      .i_pop  (w_fire),
      .o_data (wq_out),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  assign o_w_valid = !wq_empty;
  assign o_w_data = wq_out[AXI_DATA_W-1:0];
  assign o_w_last = wq_out[AXI_DATA_W];
  assign w_fire = o_w_valid && i_w_ready;

  // buffers
  always_comb begin
    buf_busy_nxt = buf_busy_r;
    if ((w_re && (w_slot_r == SLOT_W'(DRAM_BLOCK_SLOTS - 1))) || w_skip) begin
      buf_busy_nxt[trk_job_r[w_idx].buffer] = 1'b0;
    end
    if (job_fire) begin
      buf_busy_nxt[i_job.buffer] = 1'b1;
    end
  end

  // responses, taken a cycle after they arrive
  logic b_valid_r;
  logic [ID_W-1:0] b_idx;
  logic [1:0] b_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_b_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    b_idx <= i_b_id[ID_W-1:0];
    b_resp_r <= i_b_resp;
  end

  logic [TRACK_W-1:0] b_entry;
  logic b_bad;

  assign b_entry = id_entry_r[b_idx];
  assign b_bad = b_valid_r && (b_resp_r != 2'b00);

  assign o_bresp_err = b_bad;
  assign o_err_valid = b_bad && !trk_stale_r[b_entry];
  assign o_err_qid = trk_job_r[b_entry].qid;

  // the queue flags show a failed write two cycles after it, so a block handed in between
  // is matched against the error here
  logic err_d_r;
  qid_t err_qid_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_d_r <= 1'b0;
    end else begin
      err_d_r <= o_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    err_qid_d_r <= o_err_qid;
  end

  always_comb begin
    id_busy_nxt = id_busy_r;
    if (aw_load) begin
      id_busy_nxt[id_free] = 1'b1;
    end
    if (b_valid_r) begin
      id_busy_nxt[b_idx] = 1'b0;
    end
  end

  // retire in hand-off order
  logic ret_ready;
  logic ret_fire;

  assign ret_ready = (alloc_ptr_r != ret_ptr_r)
      && ((trk_bcnt_r[ret_idx] == 3'd4) || (trk_skip_r[ret_idx] && (ret_ptr_r != w_ptr_r)));
  assign o_written_valid = ret_ready && !trk_stale_r[ret_idx];
  assign o_written_qid = trk_job_r[ret_idx].qid;
  assign ret_fire = ret_ready && (trk_stale_r[ret_idx] || i_written_ready);

  always_comb begin
    trk_stale_nxt = trk_stale_r;
    trk_bcnt_nxt  = trk_bcnt_r;
    trk_skip_nxt  = trk_skip_r;
    if (aw_skip) begin
      trk_skip_nxt[aw_idx] = 1'b1;
    end
    // entries outside the live window are cleared again at hand-off
    for (int i = 0; i < TRACK_DEPTH; i++) begin
      if (i_mark_valid && (trk_job_r[i].qid == i_mark_qid)) begin
        trk_stale_nxt[i] = 1'b1;
      end
      if (o_err_valid && (trk_job_r[i].qid == o_err_qid)) begin
        trk_stale_nxt[i] = 1'b1;
      end
    end
    if (b_valid_r) begin
      trk_bcnt_nxt[b_entry] = trk_bcnt_r[b_entry] + 1'b1;
    end
    if (job_fire) begin
      trk_stale_nxt[alloc_idx] = (i_mark_valid && (i_job.qid == i_mark_qid))
          || (o_err_valid && (i_job.qid == o_err_qid)) || (err_d_r && (i_job.qid == err_qid_d_r))
          || i_job_stale;
      trk_bcnt_nxt[alloc_idx] = '0;
      trk_skip_nxt[alloc_idx] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      ret_ptr_r   <= '0;
      trk_stale_r <= '0;
      trk_bcnt_r  <= '0;
      trk_skip_r  <= '0;
      id_busy_r   <= '0;
      buf_busy_r  <= '0;
    end else begin
      if (job_fire) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      if (ret_fire) begin
        ret_ptr_r <= ret_ptr_r + 1'b1;
      end
      trk_stale_r <= trk_stale_nxt;
      trk_bcnt_r  <= trk_bcnt_nxt;
      trk_skip_r  <= trk_skip_nxt;
      id_busy_r   <= id_busy_nxt;
      buf_busy_r  <= buf_busy_nxt;
    end
  end

`ifndef SYNTHESIS
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> (i_b_id < AXI_ID_W'(ID_N)) && id_busy_r[i_b_id[ID_W-1:0]])
  else $error("sht_spill_write: write response with no burst outstanding");
  a_b_after_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> (trk_bcnt_r[b_entry] < 3'd4))
  else $error("sht_spill_write: fifth response for one block");
  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_push_r |-> !wq_full)
  else $error("sht_spill_write: data queue overflow");
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_aw_valid && !i_aw_ready) |=> o_aw_valid && $stable(
      o_aw_id
  ) && $stable(
      o_aw_addr
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_w_valid && !i_w_ready) |=> o_w_valid && $stable(
      o_w_data
  ) && $stable(
      o_w_last
  ));
  a_no_stale_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_load && (aw_burst_r == '0) |-> !trk_stale_r[aw_idx])
  else $error("sht_spill_write: first burst of a stale block");
  a_skip_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_skip |-> trk_stale_r[w_idx] && (trk_bcnt_r[w_idx] == '0));
  a_job_buffer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fire |-> !buf_busy_r[i_job.buffer])
  else $error("sht_spill_write: block handed in a busy buffer");
`endif

endmodule
