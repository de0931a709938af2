module sht_regs_status
  import sht_pkg::*;
#(
    parameter int unsigned NUM_INIT_UNITS = 3,
    localparam int unsigned OFFSET_W = 12,
    localparam int unsigned STRB_W = APB_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access, side effects at i_access
    input  logic                  i_access,
    input  logic                  i_write,
    input  logic [  OFFSET_W-1:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic [    STRB_W-1:0] i_wstrb,
    output logic                  o_hit,
    output logic                  o_write_error,
    input  logic                  i_read_take,
    output logic [APB_DATA_W-1:0] o_rdata,

    // commit sequencing
    output logic                       o_commit_copy,
    output logic                       o_commit,
    input  logic                       i_commit_busy,
    input  logic      [NUM_ICLASS-1:0] i_active_lossless,
    input  cell_cnt_t                  i_dram_cells_class[NUM_ICLASS],

    input  logic [NUM_INIT_UNITS-1:0] i_init_done_units,
    input  logic                      i_tables_cleared,
    output logic                      o_init_done,

    input cell_cnt_t                  i_pool_used       [NUM_POOLS],
    input cell_cnt_t                  i_refill_used,
    input logic      [CELL_CNT_W-1:0] i_desc_used,
    input cell_cnt_t                  i_free_cells,
    input logic      [  DRAM_BLK_W:0] i_dram_free_blocks,

    input logic       i_lossless_drop,
    input logic       i_len_err,
    input logic       i_qid_err,
    input logic       i_mcast_discard,
    input logic [1:0] i_bresp_err,
    input logic [1:0] i_rresp_err,
    input logic       i_dram_pool_empty,
    input logic       i_dram_lost,
    input logic       i_dram_lost_set,
    input logic [8:0] i_dram_lost_blocks,
    input logic       i_watermark,
    input logic       i_counter_wrap,
    input logic       i_buf_stall,

    output logic o_irq
);

  localparam int unsigned NUM_IRQS = 11;
  localparam int unsigned NUM_ERR_COUNTERS = 7;
  localparam int unsigned ERR_COUNT_W = 32;
  localparam int unsigned ERR_STEP_W = 9;
  localparam int unsigned WORD_W = OFFSET_W - 2;

  // word addresses
  localparam logic [WORD_W-1:0] ADDR_ID = WORD_W'('h000 >> 2);
  localparam logic [WORD_W-1:0] ADDR_STATUS = WORD_W'('h004 >> 2);
  localparam logic [WORD_W-1:0] ADDR_COMMIT = WORD_W'('h008 >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_STATUS = WORD_W'('h00C >> 2);
  localparam logic [WORD_W-1:0] ADDR_IRQ_ENABLE = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] ADDR_ERR_COUNT = WORD_W'('h040 >> 2);
  localparam logic [WORD_W-1:0] ADDR_FREE_CELLS = WORD_W'('h05C >> 2);
  localparam logic [WORD_W-1:0] ADDR_DESC_USED = WORD_W'('h060 >> 2);
  localparam logic [WORD_W-1:0] ADDR_DRAM_FREE_BLOCKS = WORD_W'('h064 >> 2);
  localparam logic [WORD_W-1:0] ADDR_BUF_STALL = WORD_W'('h068 >> 2);
  localparam logic [WORD_W-1:0] ADDR_POOL_USED = WORD_W'('h090 >> 2);
  localparam logic [WORD_W-1:0] ADDR_POOL_WMARK = WORD_W'('h0A0 >> 2);
  localparam logic [WORD_W-1:0] ADDR_REFILL_USED = WORD_W'('h0B4 >> 2);

  // interrupt bits
  localparam int unsigned IRQ_LOSSLESS_DROP = 0;
  localparam int unsigned IRQ_LEN_ERR = 1;
  localparam int unsigned IRQ_QID_ERR = 2;
  localparam int unsigned IRQ_MCAST_DISCARD = 3;
  localparam int unsigned IRQ_BRESP_ERR = 4;
  localparam int unsigned IRQ_RRESP_ERR = 5;
  localparam int unsigned IRQ_DRAM_POOL_EMPTY = 6;
  localparam int unsigned IRQ_DRAM_LOST = 7;
  localparam int unsigned IRQ_WATERMARK = 8;
  localparam int unsigned IRQ_COUNTER_WRAP = 9;
  localparam int unsigned IRQ_COMMIT_DONE = 10;

  typedef enum logic [3:0] {
    SEL_NONE,
    SEL_ID,
    SEL_STATUS,
    SEL_COMMIT,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_ERR_COUNT,
    SEL_FREE_CELLS,
    SEL_DESC_USED,
    SEL_DRAM_FREE_BLOCKS,
    SEL_BUF_STALL,
    SEL_POOL_USED,
    SEL_POOL_WMARK,
    SEL_REFILL_USED
  } select_e;

  select_e select;
  logic [WORD_W-1:0] word;
  logic [2:0] counter_index;
  logic [1:0] pool_index;
  logic read_capture;
  logic read_take;
  select_e read_select_r;
  logic [2:0] read_counter_r;
  logic [1:0] read_pool_r;
  logic [APB_DATA_W-1:0] read_data_nxt;
  logic [APB_DATA_W-1:0] read_data_r;
  logic write_access;
  logic [APB_DATA_W-1:0] write_mask;
  logic commit_request;
  logic commit_refused;
  logic commit_start;
  logic init_done;
  logic [NUM_ICLASS-1:0] dram_nonzero;
  logic commit_settled;

  logic [NUM_IRQS-1:0] irq_status_r;
  logic [NUM_IRQS-1:0] irq_status_nxt;
  logic [NUM_IRQS-1:0] irq_enable_r;
  logic [NUM_IRQS-1:0] irq_enable_nxt;
  logic [NUM_IRQS-1:0] irq_event;
  logic [NUM_IRQS-1:0] irq_clear;
  logic [ERR_COUNT_W-1:0] err_count_r[NUM_ERR_COUNTERS];
  logic [ERR_COUNT_W-1:0] err_count_nxt[NUM_ERR_COUNTERS];
  logic [ERR_STEP_W-1:0] err_step[NUM_ERR_COUNTERS];
  logic [ERR_COUNT_W:0] err_sum[NUM_ERR_COUNTERS];
  logic [ERR_COUNT_W-1:0] stall_count_r;
  logic [ERR_COUNT_W-1:0] stall_count_nxt;
  cell_cnt_t wmark_r[NUM_POOLS];
  cell_cnt_t wmark_nxt[NUM_POOLS];
  logic commit_done_r;
  logic commit_done_nxt;
  logic commit_copy_r;
  logic commit_r;

  // address decode
  assign word = i_offset[OFFSET_W-1:2];

  // byte lanes are chosen by the strobes, not by the low address bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_offset;
  assign unused_offset = ^i_offset[1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  assign counter_index = word[2:0];
  assign pool_index = word[1:0];

  always_comb begin
    select = SEL_NONE;
    if (word == ADDR_ID) begin
      select = SEL_ID;
    end else if (word == ADDR_STATUS) begin
      select = SEL_STATUS;
    end else if (word == ADDR_COMMIT) begin
      select = SEL_COMMIT;
    end else if (word == ADDR_IRQ_STATUS) begin
      select = SEL_IRQ_STATUS;
    end else if (word == ADDR_IRQ_ENABLE) begin
      select = SEL_IRQ_ENABLE;
    end else if (word[WORD_W-1:3] == ADDR_ERR_COUNT[WORD_W-1:3] && word[2:0] != 3'd7) begin
      select = SEL_ERR_COUNT;
    end else if (word == ADDR_FREE_CELLS) begin
      select = SEL_FREE_CELLS;
    end else if (word == ADDR_DESC_USED) begin
      select = SEL_DESC_USED;
    end else if (word == ADDR_DRAM_FREE_BLOCKS) begin
      select = SEL_DRAM_FREE_BLOCKS;
    end else if (word == ADDR_BUF_STALL) begin
      select = SEL_BUF_STALL;
    end else if (word[WORD_W-1:2] == ADDR_POOL_USED[WORD_W-1:2]) begin
      select = SEL_POOL_USED;
    end else if (word[WORD_W-1:2] == ADDR_POOL_WMARK[WORD_W-1:2]) begin
      select = SEL_POOL_WMARK;
    end else if (word == ADDR_REFILL_USED) begin
      select = SEL_REFILL_USED;
    end
  end

  assign o_hit = (select != SEL_NONE);
  assign read_capture = i_access && !i_write;
  assign read_take = i_read_take;
  assign write_access = i_access && i_write;

  for (genvar b = 0; b < STRB_W; b++) begin : g_mask
    assign write_mask[b*8+:8] = {8{i_wstrb[b]}};
  end

  // commit, refused while busy or before init done
  // the copy into the active registers is made one cycle after the write is taken, so that its
  // enable to some 20,000 flops comes from a flop and not from the bus inputs
  assign commit_request = i_write && (select == SEL_COMMIT) && i_wstrb[0] && i_wdata[0];
  assign commit_refused = i_commit_busy || commit_copy_r || !init_done;
  assign commit_start   = i_access && commit_request && !commit_refused;
  assign o_commit_copy  = commit_copy_r;

  always_comb begin
    o_write_error = 1'b0;
    if (i_write) begin
      unique case (select)
        SEL_COMMIT: o_write_error = commit_request && commit_refused;
        SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_NONE: o_write_error = 1'b0;
        default: o_write_error = 1'b1;
      endcase
    end
  end

  assign init_done   = (&i_init_done_units) && i_tables_cleared;
  assign o_init_done = init_done;

  // read address, decoded in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_select_r  <= SEL_NONE;
      read_counter_r <= '0;
      read_pool_r    <= '0;
    end else if (read_capture) begin
      read_select_r  <= select;
      read_counter_r <= counter_index;
      read_pool_r    <= pool_index;
    end
  end

  // read data, taken in the select cycle together with the clear of a counter
  always_comb begin
    read_data_nxt = '0;
    unique case (read_select_r)
      SEL_ID: read_data_nxt = BLOCK_ID;
      SEL_STATUS: read_data_nxt = {28'd0, i_commit_busy, i_dram_lost, commit_done_r, init_done};
      SEL_IRQ_STATUS: read_data_nxt = APB_DATA_W'(irq_status_r);
      SEL_IRQ_ENABLE: read_data_nxt = APB_DATA_W'(irq_enable_r);
      SEL_FREE_CELLS: read_data_nxt = APB_DATA_W'(i_free_cells);
      SEL_DESC_USED: read_data_nxt = APB_DATA_W'(i_desc_used);
      SEL_DRAM_FREE_BLOCKS: read_data_nxt = APB_DATA_W'(i_dram_free_blocks);
      SEL_BUF_STALL: read_data_nxt = stall_count_r;
      SEL_POOL_USED: read_data_nxt = APB_DATA_W'(i_pool_used[read_pool_r]);
      SEL_POOL_WMARK: read_data_nxt = APB_DATA_W'(wmark_r[read_pool_r]);
      SEL_REFILL_USED: read_data_nxt = APB_DATA_W'(i_refill_used);
      default: read_data_nxt = '0;
    endcase
    for (int c = 0; c < NUM_ERR_COUNTERS; c++) begin
      if (read_select_r == SEL_ERR_COUNT && read_counter_r == 3'(c)) begin
        read_data_nxt = read_data_nxt | err_count_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_data_r <= '0;
    end else if (read_take) begin
      read_data_r <= read_data_nxt;
    end
  end

  assign o_rdata = read_data_r;

  // error counters, saturating, cleared by a read
  assign err_step[0] = ERR_STEP_W'(i_len_err);
  assign err_step[1] = ERR_STEP_W'(i_qid_err);
  assign err_step[2] = ERR_STEP_W'(i_mcast_discard);
  assign err_step[3] = ERR_STEP_W'(i_lossless_drop);
  assign err_step[4] = ERR_STEP_W'(i_bresp_err);
  assign err_step[5] = ERR_STEP_W'(i_rresp_err);
  assign err_step[6] = i_dram_lost_blocks;

  always_comb begin
    for (int c = 0; c < NUM_ERR_COUNTERS; c++) begin
      err_sum[c] = {1'b0, err_count_r[c]} + (ERR_COUNT_W + 1)'(err_step[c]);
      err_count_nxt[c] = err_sum[c][ERR_COUNT_W] ? '1 : err_sum[c][ERR_COUNT_W-1:0];
      if (read_take && read_select_r == SEL_ERR_COUNT && read_counter_r == 3'(c)) begin
        err_count_nxt[c] = ERR_COUNT_W'(err_step[c]);
      end
    end
  end

  // buffer stall cycles, saturating, cleared by a read
  always_comb begin
    stall_count_nxt = stall_count_r;
    if (i_buf_stall && stall_count_r != '1) begin
      stall_count_nxt = stall_count_r + 1'b1;
    end
    if (read_take && read_select_r == SEL_BUF_STALL) begin
      stall_count_nxt = ERR_COUNT_W'(i_buf_stall);
    end
  end

  // pool watermarks, highest since the last read
  always_comb begin
    for (int p = 0; p < NUM_POOLS; p++) begin
      wmark_nxt[p] = (i_pool_used[p] > wmark_r[p]) ? i_pool_used[p] : wmark_r[p];
      if (read_take && read_select_r == SEL_POOL_WMARK && read_pool_r == 2'(p)) begin
        wmark_nxt[p] = i_pool_used[p];
      end
    end
  end

  // commit done waits for the refresh and for dram cells of lossless classes
  for (genvar k = 0; k < NUM_ICLASS; k++) begin : g_dram
    assign dram_nonzero[k] = |i_dram_cells_class[k];
  end

  assign commit_settled = !i_commit_busy && (i_dram_lost || !(|(i_active_lossless & dram_nonzero)));

  always_comb begin
    commit_done_nxt = commit_done_r;
    if (commit_copy_r) begin
      commit_done_nxt = 1'b0;
    end else if (!commit_done_r && commit_settled) begin
      commit_done_nxt = 1'b1;
    end
  end

  // interrupts
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LOSSLESS_DROP] = i_lossless_drop;
    irq_event[IRQ_LEN_ERR] = i_len_err;
    irq_event[IRQ_QID_ERR] = i_qid_err;
    irq_event[IRQ_MCAST_DISCARD] = i_mcast_discard;
    irq_event[IRQ_BRESP_ERR] = i_bresp_err != '0;
    irq_event[IRQ_RRESP_ERR] = i_rresp_err != '0;
    irq_event[IRQ_DRAM_POOL_EMPTY] = i_dram_pool_empty;
    irq_event[IRQ_DRAM_LOST] = i_dram_lost_set;
    irq_event[IRQ_WATERMARK] = i_watermark;
    irq_event[IRQ_COUNTER_WRAP] = i_counter_wrap;
    irq_event[IRQ_COMMIT_DONE] = commit_done_nxt && !commit_done_r;
  end

  always_comb begin
    irq_clear = '0;
    irq_enable_nxt = irq_enable_r;
    if (write_access && select == SEL_IRQ_STATUS) begin
      irq_clear = NUM_IRQS'(i_wdata & write_mask);
    end
    if (write_access && select == SEL_IRQ_ENABLE) begin
      irq_enable_nxt = NUM_IRQS'((i_wdata & write_mask) | (APB_DATA_W'(irq_enable_r) & ~write_mask));
    end
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      for (int c = 0; c < NUM_ERR_COUNTERS; c++) begin
        err_count_r[c] <= '0;
      end
      for (int p = 0; p < NUM_POOLS; p++) begin
        wmark_r[p] <= '0;
      end
      stall_count_r <= '0;
      commit_done_r <= 1'b1;
      commit_copy_r <= 1'b0;
      commit_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      err_count_r <= err_count_nxt;
      wmark_r <= wmark_nxt;
      stall_count_r <= stall_count_nxt;
      commit_done_r <= commit_done_nxt;
      commit_copy_r <= commit_start;
      commit_r <= commit_copy_r;
    end
  end

  assign o_commit = commit_r;
  // the flops clear only at the end of the first reset cycle
  assign o_irq = i_rst_n && |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  a_one_commit_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_copy_r |-> !i_commit_busy);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_commit |=> !o_commit);
  a_busy_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> !commit_done_r);
  a_irq_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);
  a_done_not_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $rose(
      commit_done_r
  ) |-> $past(
      !i_commit_busy
  ));
`endif

endmodule
