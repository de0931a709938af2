// Bound into the spill engine only when this file is added to a run, so the
// default testbench and the gate-level runs do not see the design's inside.
// +EXIT_WATCH=N prints what the exit scan reads, every migration state change
// and the turns and blocks of each queue, without a bus access, so the run is
// not disturbed.
module sht_tb_spill_watch
  import sht_pkg::*;
  import sht_tb_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_answer,
    input qid_t                        i_qid,
    input logic       [  CELL_CNT_W:0] i_occupancy,
    input cell_cnt_t                   i_onchip,
    input cell_cnt_t                   i_dram,
    input logic       [          15:0] i_exit,
    input logic                        i_close,
    input logic       [NUM_QUEUES-1:0] i_spilling,
    input logic       [NUM_QUEUES-1:0] i_closing,
    input logic                        i_grant,
    input qid_t                        i_grant_qid,
    input logic       [NUM_QUEUES-1:0] i_big,
    input logic       [NUM_QUEUES-1:0] i_any_cells,
    input logic       [NUM_QUEUES-1:0] i_refill_idle,
    input logic                        i_store,
    input logic       [NUM_QUEUES-1:0] i_cont_hit,
    input logic                        i_pend,
    input logic                        i_turn_load,
    input qid_t                        i_turn_qid,
    input cell_cnt_t                   i_turn_t_cells,
    input pkt_cells_t                  i_turn_unstaged,
    input logic                        i_turn_idle,
    input logic                        i_block,
    input qid_t                        i_block_qid,
    input logic       [           5:0] i_block_count
);

  int period;
  longint next_print;
  int reads[int];
  int lowest[int];
  int onchip[int];
  int dram[int];
  int closes[int];
  int limit[int];
  // turns by the condition that let them start: a block's worth, refill
  // idle, closing, or none of these, by the flags behind the grant's work bit
  // and again by the state the turn loads
  logic [NUM_QUEUES-1:0] big_seen;
  logic [NUM_QUEUES-1:0] any_seen;
  logic [NUM_QUEUES-1:0] idle_seen;
  int grant_kind[int];
  longint stored_at[int];
  logic [NUM_QUEUES-1:0] cont_seen;
  int details;
  int granted_full[int];
  int granted_idle[int];
  int granted_other[int];
  int turns_full[int];
  int turns_idle[int];
  int turns_closing[int];
  int turns_other[int];
  int blocks[int];
  int short_blocks[int];
  int block_cells[int];
  logic [NUM_QUEUES-1:0] spilling_seen;
  logic [NUM_QUEUES-1:0] closing_seen;
  logic seen_valid;

  initial begin
    if (!$value$plusargs("EXIT_WATCH=%d", period)) period = 0;
    next_print = period;
  end

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) seen_valid <= 1'b0;
    if (period > 0 && i_rst_n === 1'b1) begin
      int q;
      string line;

      // exit scan answers
      if (i_answer) begin
        q = int'(i_qid);
        if (!reads.exists(q)) begin
          reads[q]  = 0;
          closes[q] = 0;
          lowest[q] = int'(i_occupancy);
        end
        reads[q]++;
        if (int'(i_occupancy) < lowest[q]) lowest[q] = int'(i_occupancy);
        onchip[q] = int'(i_onchip);
        dram[q]   = int'(i_dram);
        limit[q]  = int'(i_exit);
        if (i_close) closes[q]++;
      end

      // turn starts and blocks
      if (i_grant) begin
        q = int'(i_grant_qid);
        grant_kind[q] = big_seen[q] ? 0 : (any_seen[q] && idle_seen[q]) ? 1 : 2;
        if (grant_kind[q] == 2 && i_spilling[q] && details < 40) begin
          details++;
          $display(
              "grant %0d: queue %0d without a start condition, %0d cycles after its store, continuation bit %0d, kept %0d, big now %0d",
              cycle, q, stored_at.exists(q) ? cycle - stored_at[q] : -1, cont_seen[q], i_pend,
              i_big[q]);
        end
      end
      if (i_store) stored_at[int'(i_turn_qid)] = cycle;
      cont_seen <= i_cont_hit;
      big_seen  <= i_big;
      any_seen  <= i_any_cells;
      idle_seen <= i_refill_idle;
      if (i_turn_load) begin
        q = int'(i_turn_qid);
        if (!granted_full.exists(q)) begin
          granted_full[q]  = 0;
          granted_idle[q]  = 0;
          granted_other[q] = 0;
        end
        if (i_spilling[q] && grant_kind.exists(q)) begin
          if (grant_kind[q] == 0) granted_full[q]++;
          else if (grant_kind[q] == 1) granted_idle[q]++;
          else granted_other[q]++;
        end
        grant_kind.delete(q);
        if (!turns_full.exists(q)) begin
          turns_full[q] = 0;
          turns_idle[q] = 0;
          turns_closing[q] = 0;
          turns_other[q] = 0;
        end
        if (!i_spilling[q]) turns_closing[q]++;
        else if (int'(i_turn_t_cells) + int'(i_turn_unstaged) >= 31) turns_full[q]++;
        else if (i_turn_idle) turns_idle[q]++;
        else turns_other[q]++;
      end
      if (i_block) begin
        q = int'(i_block_qid);
        if (!blocks.exists(q)) begin
          blocks[q] = 0;
          short_blocks[q] = 0;
          block_cells[q] = 0;
        end
        blocks[q]++;
        block_cells[q] += int'(i_block_count);
        if (i_block_count < 31) short_blocks[q]++;
      end

      // state changes
      if (seen_valid && (i_spilling != spilling_seen || i_closing != closing_seen))
        for (int i = 0; i < NUM_QUEUES; i++)
        if ({i_spilling[i], i_closing[i]} != {spilling_seen[i], closing_seen[i]})
          $display(
              "watch %0d: queue %0d %s",
              cycle,
              i,
              i_spilling[i] ? "SPILLING" : i_closing[i] ? "CLOSING" : "NORMAL"
          );
      spilling_seen <= i_spilling;
      closing_seen  <= i_closing;
      seen_valid    <= 1'b1;

      // summary per queue read
      if (cycle >= next_print) begin
        line = $sformatf("watch %0d:", cycle);
        foreach (reads[i])
        line = {
          line,
          $sformatf(
              " | q%0d %0d reads, min %0d, last %0d+%0d, exit %0d, %0d closes",
              i,
              reads[i],
              lowest[i],
              onchip[i],
              dram[i],
              limit[i],
              closes[i]
          )
        };
        if (reads.num() > 0) $display("%s", line);
        reads.delete();
        line = $sformatf("turns %0d:", cycle);
        foreach (turns_full[i])
        line = {
          line,
          $sformatf(
              " | q%0d %0d full, %0d idle, %0d closing, %0d other (granted %0d full, %0d idle, %0d other)",
              i,
              turns_full[i],
              turns_idle[i],
              turns_closing[i],
              turns_other[i],
              granted_full.exists(
                i
              ) ? granted_full[i] : 0,
              granted_idle.exists(
                i
              ) ? granted_idle[i] : 0,
              granted_other.exists(
                i
              ) ? granted_other[i] : 0
          )
        };
        foreach (blocks[i])
        line = {
          line,
          $sformatf(
              " | q%0d %0d blocks, %0d short, %.1f cells",
              i,
              blocks[i],
              short_blocks[i],
              real'(block_cells[i]) / real'(blocks[i])
          )
        };
        if (turns_full.num() > 0 || blocks.num() > 0) $display("%s", line);
        turns_full.delete();
        turns_idle.delete();
        turns_closing.delete();
        turns_other.delete();
        granted_full.delete();
        granted_idle.delete();
        granted_other.delete();
        blocks.delete();
        short_blocks.delete();
        block_cells.delete();
        next_print += period;
      end
    end
  end

endmodule

bind sht_spill sht_tb_spill_watch u_spill_watch (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_answer       ((u_exit.state_r == u_exit.X_WAIT) && u_exit.i_occ_resp_valid),
    .i_qid          (u_exit.qid_r),
    .i_occupancy    (u_exit.occupancy),
    .i_onchip       (u_exit.i_occ_onchip),
    .i_dram         (u_exit.i_occ_dram),
    .i_exit         (u_exit.spill_exit_r),
    .i_close        (u_exit.o_close_valid),
    .i_spilling     (u_flags.spilling_r),
    .i_closing      (u_flags.closing_r),
    .i_grant        (u_turn.grant_take && !u_turn.cont_take),
    .i_grant_qid    (u_turn.i_grant_qid),
    .i_big          (u_flags.i_big),
    .i_any_cells    (u_flags.i_any_cells),
    .i_refill_idle  (u_flags.i_refill_idle),
    .i_store        (u_turn.store_done),
    .i_cont_hit     (u_flags.cont_hit),
    .i_pend         (u_turn.state_r != u_turn.S_IDLE),
    .i_turn_load    ((u_turn.state_r == u_turn.S_LOAD_WAIT) && u_turn.i_load_valid),
    .i_turn_qid     (u_turn.qid_r),
    .i_turn_t_cells (u_turn.i_load_entry.t_cells),
    .i_turn_unstaged(u_turn.i_load_entry.unstaged),
    .i_turn_idle    (u_turn.i_load_entry.wd == '0),
    .i_block        (u_turn.o_job_valid && u_turn.i_job_ready),
    .i_block_qid    (u_turn.o_job.qid),
    .i_block_count  (6'(u_turn.o_job.count))
);
