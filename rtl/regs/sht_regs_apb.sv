module sht_regs_apb
  import sht_pkg::*;
#(
    localparam int unsigned OFFSET_W = 12,
    localparam int unsigned STRB_W = APB_DATA_W / 8,
    localparam int unsigned TABLE_WORD_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [    STRB_W-1:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // flop registers
    output logic                  o_flop_access,
    output logic [  OFFSET_W-1:0] o_flop_offset,
    output logic                  o_flop_read_take,
    input  logic                  i_cfg_hit,
    input  logic                  i_cfg_read_only,
    input  logic [APB_DATA_W-1:0] i_cfg_rdata,
    input  logic                  i_status_hit,
    input  logic                  i_status_write_error,
    input  logic [APB_DATA_W-1:0] i_status_rdata,

    input logic i_init_done,
    input logic i_commit_busy,

    // shadow tables
    output logic                    o_qcfg_op_prep,
    output logic                    o_mcast_op_prep,
    output logic                    o_qcfg_op_valid,
    output logic                    o_mcast_op_valid,
    output logic                    o_table_write,
    output qid_t                    o_table_index,
    output logic [TABLE_WORD_W-1:0] o_table_word,
    output logic [  APB_DATA_W-1:0] o_table_wdata,
    output logic [      STRB_W-1:0] o_table_wstrb,
    input  logic                    i_table_done,
    input  logic [  APB_DATA_W-1:0] i_table_rdata,

    // queue counters and state
    output logic      o_cnt_rd_valid,
    output qid_t      o_cnt_rd_qid,
    input  logic      i_cnt_rd_ready,
    input  logic      i_cnt_rd_resp_valid,
    input  cell_cnt_t i_cnt_rd_onchip,
    input  cell_cnt_t i_cnt_rd_min,
    input  cell_cnt_t i_cnt_rd_dram,

    output logic       o_qstat_rd_valid,
    output qid_t       o_qstat_rd_qid,
    input  logic       i_qstat_rd_valid,
    input  mig_state_e i_qstat_rd_state,

    // statistics
    output logic                         o_stats_rd_valid,
    input  logic                         i_stats_rd_ready,
    output qid_t                         o_stats_rd_qid,
    output logic      [TABLE_WORD_W-1:0] o_stats_rd_word,
    output cell_cnt_t                    o_stats_rd_restart,
    input  logic                         i_stats_rd_resp_valid,
    input  logic      [  APB_DATA_W-1:0] i_stats_rd_data
);

  localparam logic [3:0] WINDOW_FLOP = 4'h0;
  localparam logic [3:0] WINDOW_QCFG = 4'(APB_QCFG_BASE >> 16);
  localparam logic [3:0] WINDOW_QSTAT = 4'(APB_QSTAT_BASE >> 16);
  localparam logic [3:0] WINDOW_MCAST = 4'(APB_MCAST_BASE >> 16);
  localparam logic [3:0] WINDOW_STATS = 4'(APB_STATS_BASE >> 16);
  localparam logic [TABLE_WORD_W-1:0] UNUSED_COPY = 3'd7;

  localparam logic [TABLE_WORD_W-1:0] QSTAT_ONCHIP = 3'd0;
  localparam logic [TABLE_WORD_W-1:0] QSTAT_MIN = 3'd1;
  localparam logic [TABLE_WORD_W-1:0] QSTAT_DRAM = 3'd2;
  localparam logic [TABLE_WORD_W-1:0] STATS_WMARK = 3'd6;

  typedef enum logic [3:0] {
    ACC_IDLE,
    ACC_RESP,
    ACC_FLOP_SELECT,
    ACC_FLOP_MERGE,
    ACC_TABLE_WAIT,
    ACC_TABLE_ISSUE,
    ACC_TABLE_READ,
    ACC_CNT_REQ,
    ACC_CNT_RESP,
    ACC_QSTAT_REQ,
    ACC_QSTAT_RESP,
    ACC_STATS_REQ,
    ACC_STATS_RESP
  } acc_state_e;

  typedef enum logic [1:0] {
    KIND_QCFG,
    KIND_MCAST,
    KIND_QSTAT,
    KIND_STATS
  } kind_e;

  acc_state_e state_r;
  acc_state_e state_nxt;
  kind_e kind_r;
  kind_e kind_nxt;
  logic write_r;
  logic write_nxt;
  qid_t index_r;
  qid_t index_nxt;
  logic [TABLE_WORD_W-1:0] word_r;
  logic [TABLE_WORD_W-1:0] word_nxt;
  logic [APB_DATA_W-1:0] wdata_r;
  logic [APB_DATA_W-1:0] wdata_nxt;
  logic [STRB_W-1:0] wstrb_r;
  logic [STRB_W-1:0] wstrb_nxt;
  logic [APB_DATA_W-1:0] prdata_r;
  logic [APB_DATA_W-1:0] prdata_nxt;
  logic pready_r;
  logic pready_nxt;
  logic pslverr_r;
  logic pslverr_nxt;

  logic [3:0] window;
  logic capture;
  logic flop_window;
  logic qcfg_hit;
  logic qstat_hit;
  logic mcast_hit;
  logic stats_hit;
  logic table_ready;
  logic stats_restart;

  // window decode
  assign window = i_paddr[APB_ADDR_W-1:16];
  assign flop_window = (window == WINDOW_FLOP) && (i_paddr[15:OFFSET_W] == '0);
  assign qcfg_hit = (window == WINDOW_QCFG) && (i_paddr[15:14] == 2'd0);
  assign qstat_hit = (window == WINDOW_QSTAT) && (i_paddr[15:14] == 2'd0);
  assign mcast_hit = (window == WINDOW_MCAST) && (i_paddr[15:13] == 3'd0)
      && (i_paddr[4:2] != UNUSED_COPY);
  assign stats_hit = (window == WINDOW_STATS) && (i_paddr[15] == 1'b0) && (i_paddr[4:2] != 3'd7);

  // a transfer is taken in its setup phase, or in an access phase with no setup seen
  assign capture = (state_r == ACC_IDLE) && i_psel;
  assign o_flop_access = capture && flop_window;
  assign o_flop_offset = i_paddr[OFFSET_W-1:0];
  assign o_flop_read_take = (state_r == ACC_FLOP_SELECT);

  assign table_ready = i_init_done && !i_commit_busy;

  always_comb begin
    state_nxt = state_r;
    kind_nxt = kind_r;
    write_nxt = write_r;
    index_nxt = index_r;
    word_nxt = word_r;
    wdata_nxt = wdata_r;
    wstrb_nxt = wstrb_r;
    prdata_nxt = prdata_r;
    pslverr_nxt = pslverr_r;

    unique case (state_r)
      ACC_IDLE: begin
        if (i_psel) begin
          write_nxt = i_pwrite;
          wdata_nxt = i_pwdata;
          wstrb_nxt = i_pstrb;
          index_nxt = i_paddr[13:4];
          word_nxt = TABLE_WORD_W'(i_paddr[3:2]);
          prdata_nxt = '0;
          pslverr_nxt = 1'b0;
          state_nxt = ACC_RESP;
          if (flop_window && i_cfg_hit) begin
            pslverr_nxt = i_pwrite && i_cfg_read_only;
            if (!i_pwrite) begin
              state_nxt = ACC_FLOP_SELECT;
            end
          end else if (flop_window && i_status_hit) begin
            pslverr_nxt = i_pwrite && i_status_write_error;
            if (!i_pwrite) begin
              state_nxt = ACC_FLOP_SELECT;
            end
          end else if (qcfg_hit) begin
            kind_nxt  = KIND_QCFG;
            state_nxt = ACC_TABLE_WAIT;
          end else if (mcast_hit) begin
            kind_nxt  = KIND_MCAST;
            index_nxt = qid_t'(i_paddr[12:5]);
            word_nxt  = i_paddr[4:2];
            state_nxt = ACC_TABLE_WAIT;
          end else if (qstat_hit) begin
            kind_nxt = KIND_QSTAT;
            if (i_pwrite) begin
              pslverr_nxt = 1'b1;
            end else begin
              state_nxt = ACC_TABLE_WAIT;
            end
          end else if (stats_hit) begin
            kind_nxt  = KIND_STATS;
            index_nxt = i_paddr[14:5];
            word_nxt  = i_paddr[4:2];
            if (i_pwrite) begin
              pslverr_nxt = 1'b1;
            end else begin
              state_nxt = ACC_TABLE_WAIT;
            end
          end else begin
            pslverr_nxt = 1'b1;
          end
        end
      end

      // the first level of the select is registered in the units, the second is merged here
      ACC_FLOP_SELECT: begin
        state_nxt = ACC_FLOP_MERGE;
      end

      ACC_FLOP_MERGE: begin
        prdata_nxt = i_cfg_rdata | i_status_rdata;
        state_nxt  = ACC_RESP;
      end

      ACC_TABLE_WAIT: begin
        if (table_ready) begin
          unique case (kind_r)
            KIND_STATS: state_nxt = (word_r == STATS_WMARK) ? ACC_CNT_REQ : ACC_STATS_REQ;
            KIND_QSTAT: begin
              unique case (word_r)
                QSTAT_ONCHIP, QSTAT_MIN, QSTAT_DRAM: state_nxt = ACC_CNT_REQ;
                default: state_nxt = ACC_QSTAT_REQ;
              endcase
            end
            default: state_nxt = ACC_TABLE_ISSUE;
          endcase
        end
      end

      ACC_TABLE_ISSUE: begin
        state_nxt = ACC_TABLE_READ;
      end

      ACC_TABLE_READ: begin
        if (i_table_done) begin
          prdata_nxt = write_r ? '0 : i_table_rdata;
          state_nxt  = ACC_RESP;
        end
      end

      ACC_CNT_REQ: begin
        if (i_cnt_rd_ready) begin
          state_nxt = ACC_CNT_RESP;
        end
      end

      ACC_CNT_RESP: begin
        if (stats_restart) begin
          state_nxt = ACC_STATS_RESP;
        end else if (i_cnt_rd_resp_valid) begin
          unique case (word_r)
            QSTAT_MIN: prdata_nxt = APB_DATA_W'(i_cnt_rd_min);
            QSTAT_DRAM: prdata_nxt = APB_DATA_W'(i_cnt_rd_dram);
            default: prdata_nxt = APB_DATA_W'(i_cnt_rd_onchip);
          endcase
          state_nxt = ACC_RESP;
        end
      end

      ACC_QSTAT_REQ: begin
        state_nxt = ACC_QSTAT_RESP;
      end

      ACC_QSTAT_RESP: begin
        if (i_qstat_rd_valid) begin
          prdata_nxt = APB_DATA_W'(i_qstat_rd_state);
          state_nxt  = ACC_RESP;
        end
      end

      ACC_STATS_REQ: begin
        if (i_stats_rd_ready) begin
          state_nxt = ACC_STATS_RESP;
        end
      end

      ACC_STATS_RESP: begin
        if (i_stats_rd_resp_valid) begin
          prdata_nxt = i_stats_rd_data;
          state_nxt  = ACC_RESP;
        end
      end

      ACC_RESP: begin
        if (i_psel && i_penable) begin
          state_nxt = ACC_IDLE;
        end
      end

      default: begin
        state_nxt = ACC_IDLE;
      end
    endcase
  end

  assign pready_nxt = (state_nxt == ACC_RESP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ACC_IDLE;
      kind_r    <= KIND_QCFG;
      write_r   <= 1'b0;
      index_r   <= '0;
      word_r    <= '0;
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      kind_r    <= kind_nxt;
      write_r   <= write_nxt;
      index_r   <= index_nxt;
      word_r    <= word_nxt;
      pready_r  <= pready_nxt;
      pslverr_r <= pslverr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wdata_r  <= wdata_nxt;
    wstrb_r  <= wstrb_nxt;
    prdata_r <= prdata_nxt;
  end

  assign o_prdata = prdata_r;
  // no transfer completes in the first reset cycle, before the flops clear
  assign o_pready = i_rst_n && pready_r;
  assign o_pslverr = pslverr_r && o_pready;

  // a table access is announced in the cycle before it is issued
  assign o_qcfg_op_prep = (state_r == ACC_TABLE_WAIT) && table_ready && (kind_r == KIND_QCFG);
  assign o_mcast_op_prep = (state_r == ACC_TABLE_WAIT) && table_ready && (kind_r == KIND_MCAST);
  assign o_qcfg_op_valid = (state_r == ACC_TABLE_ISSUE) && (kind_r == KIND_QCFG);
  assign o_mcast_op_valid = (state_r == ACC_TABLE_ISSUE) && (kind_r == KIND_MCAST);
  assign o_table_write = write_r;
  assign o_table_index = index_r;
  assign o_table_word = word_r;
  assign o_table_wdata = wdata_r;
  assign o_table_wstrb = wstrb_r;

  assign o_cnt_rd_valid = (state_r == ACC_CNT_REQ);
  assign o_cnt_rd_qid = index_r;
  assign o_qstat_rd_valid = (state_r == ACC_QSTAT_REQ);
  assign o_qstat_rd_qid = index_r;

  // A watermark read restarts from the queue's occupancy, so it first reads the admission
  // counters. Its request leaves in the cycle of their answer. Admission made no decision in that
  // slot, so no occupancy change meets the read in that cycle.
  assign stats_restart = (state_r == ACC_CNT_RESP) && (kind_r == KIND_STATS) && i_cnt_rd_resp_valid;
  assign o_stats_rd_valid = (state_r == ACC_STATS_REQ) || stats_restart;
  assign o_stats_rd_qid = index_r;
  assign o_stats_rd_word = word_r;
  assign o_stats_rd_restart = i_cnt_rd_onchip;

`ifndef SYNTHESIS
  // requester side of the bus
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_psel && !i_penable |=> i_psel && i_penable)
  else $error("sht_regs_apb: setup phase not followed by access phase");
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_psel && i_penable |-> $past(
      i_psel
  ));
  a_stable_in_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_psel && !(i_penable && o_pready) |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))
  else $error("sht_regs_apb: address or data changed while waiting");

  // completer side
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_pslverr);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_flop_read_two_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && state_r == ACC_FLOP_SELECT |=> state_r == ACC_FLOP_MERGE ##1 state_r == ACC_RESP && o_pready && !o_pslverr)
  else $error("sht_regs_apb: flop read not answered two cycles after its select");
  a_flop_read_from_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && state_r == ACC_FLOP_SELECT |-> $past(
      capture && !i_pwrite
  ));
  a_cnt_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_cnt_rd_valid && !i_cnt_rd_ready |=> o_cnt_rd_valid && $stable(
      o_cnt_rd_qid
  ));
  a_cnt_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cnt_rd_resp_valid |-> state_r == ACC_CNT_RESP);
  a_qstat_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qstat_rd_valid |-> state_r == ACC_QSTAT_RESP);
  a_stats_restart_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stats_restart |-> i_stats_rd_ready)
  else $error("sht_regs_apb: watermark read not taken with its occupancy");
  a_stats_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stats_rd_resp_valid |-> state_r == ACC_STATS_RESP);
  a_stats_waits_for_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stats_rd_valid |-> i_init_done && !i_commit_busy);
  a_qstat_waits_for_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cnt_rd_valid || o_qstat_rd_valid) |-> i_init_done && !i_commit_busy);
  a_table_waits_for_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_qcfg_op_valid || o_mcast_op_valid) |-> i_init_done && !i_commit_busy);
`endif

endmodule
