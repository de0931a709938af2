module sht_spill_turn
  import sht_pkg::*;
  import sht_cellbuf_pkg::cell_link_t;
  import sht_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // grant from the arbiter, answered in the next cycle
    input  logic                  i_grant_valid,
    input  qid_t                  i_grant_qid,
    input  logic [NUM_QUEUES-1:0] i_work,
    output logic                  o_result_valid,
    output logic                  o_result_used,
    output logic                  o_busy,
    output logic                  o_pend_valid,
    output qid_t                  o_pend_qid,

    // queue in a turn or an abandon
    output logic o_active_valid,
    output qid_t o_active_qid,
    input  logic i_may_pop,
    input  logic i_abort,
    output logic o_close_valid,

    // abandon picked by the top
    input  logic i_abandon_valid,
    input  qid_t i_abandon_qid,
    output logic o_abandon_take,
    output qid_t o_abandon_take_qid,
    output logic o_pick_take,

    // segment state
    output logic        o_op_valid,
    input  logic        i_op_ready,
    output op_e         o_op_kind,
    output turn_store_t o_op_store,
    input  logic        i_load_valid,
    // the counts shared with other ops stay in the state ram
    /* verilator lint_off UNUSEDSIGNAL */
    input  qstate_t     i_load_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // pops of the head of T
    output logic     o_sp_req_valid,
    input  logic     i_sp_req_ready,
    output sp_req_t  o_sp_req,
    output logic     o_sp_stop,
    // the queue numbers of the answers are only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     i_sp_ack_valid,
    input  sp_ack_t  i_sp_ack,
    input  logic     i_sp_resp_valid,
    input  sp_resp_t i_sp_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // spill read of the cell buffer
    output logic                         o_spr_valid,
    input  logic                         i_spr_ready,
    output cell_id_t                     o_spr_cell,
    input  logic                         i_spd_valid,
    input  logic       [CELL_DATA_W-1:0] i_spd_data,
    input  cell_link_t                   i_spd_meta,

    // block allocation
    output logic      o_alloc_want,
    input  logic      i_alloc_busy,
    input  logic      i_alloc_done,
    input  logic      i_alloc_ok,
    input  dram_blk_t i_alloc_blk,

    // staging and hand-off
    output logic                       o_stage_we,
    output logic     [       SLOT_W:0] o_stage_addr,
    output logic     [CELL_DATA_W-1:0] o_stage_data,
    input  logic     [            1:0] i_buffer_free,
    output logic                       o_job_valid,
    input  logic                       i_job_ready,
    output blk_job_t                   o_job,

    // abandon results
    output logic                       o_free_valid,
    input  logic                       i_free_ready,
    output dram_blk_t [RING_SLOTS-1:0] o_free_ring,
    output logic      [    RING_W-1:0] o_free_ring_n,
    output logic      [           7:0] o_lost_blocks,
    output logic                       o_abandoned,
    output cell_cnt_t                  o_abandoned_pkts
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_LOAD,
    S_LOAD_WAIT,
    S_OPEN,
    S_RUN,
    S_ALLOC_HDR,
    S_HAND,
    S_STORE,
    S_AB_START,
    S_AB_DROP,
    S_AB_FREE,
    S_AB_LOST
  } state_e;

  // pop stage: pops may be raised, a block is wanted for a head that did not fit, or done
  typedef enum logic [1:0] {
    P_IDLE,
    P_ALLOC,
    P_STOP
  } pop_state_e;

  state_e state_r;
  state_e state_nxt;
  logic abandon_job_r;
  logic abandon_job_nxt;
  qid_t qid_r;
  qid_t qid_nxt;
  logic aborting_r;

  // segment context of the queue
  dram_blk_t [RING_SLOTS-1:0] ring_r;
  dram_blk_t [RING_SLOTS-1:0] ring_nxt;
  logic [RING_W-1:0] ring_n_r;
  logic [RING_W-1:0] ring_n_nxt;
  logic broken_r;
  logic broken_nxt;
  cell_cnt_t t_popped_r;
  cell_cnt_t t_popped_nxt;
  cell_cnt_t pkts_popped_r;
  cell_cnt_t pkts_popped_nxt;
  logic handed_r;
  logic handed_nxt;
  logic buffer_r;
  logic buffer_nxt;
  logic [WD_W:0] lost_r;
  logic [WD_W:0] lost_nxt;
  cell_cnt_t ab_pkts_r;

  // pop stage
  pop_state_e pop_state_r;
  pop_state_e pop_state_nxt;
  logic pop_valid_r;
  pkt_cells_t pop_room_r;
  logic ack_wait_r;
  logic [1:0] resp_wait_r;
  pkt_cells_t claimed_r;
  pkt_cells_t claimed_nxt;

  // walk
  logic walk;
  logic walk_drop;
  logic walk_idle;
  pkt_cells_t unstaged;
  chain_t chain;
  pkt_info_t info;
  logic [SLOT_W-1:0] issued;
  logic [POPPED_CNT_W-1:0] popped_count;
  logic open_block;

  assign o_busy = state_r != S_IDLE;
  assign o_active_valid = state_r != S_IDLE;
  assign o_active_qid = qid_r;

  // A grant that arrives during a turn is kept for the next turn, which then starts
  // straight after the store instead of waiting for the arbiter to come round again.
  logic pend_valid_r;
  qid_t pend_qid_r;
  logic grant_take;
  logic pend_start;
  logic store_end;
  logic abandon_first;

  assign grant_take = i_grant_valid && i_work[i_grant_qid] && !pend_valid_r
      && ((state_r == S_IDLE) || (i_grant_qid != qid_r));
  // A picked abandon goes ahead of a kept grant when a turn ends, so it waits for one turn
  // at most while refill holds the queue's reads. A kept grant of the same queue goes first,
  // and its turn is aborted.
  assign store_end = (state_r == S_STORE) && i_op_ready && !aborting_r;
  assign abandon_first = store_end && i_abandon_valid
      && !(pend_valid_r && (pend_qid_r == i_abandon_qid));
  assign pend_start = ((state_r == S_IDLE) || (store_end && !abandon_first)) && pend_valid_r;
  assign o_pend_valid = pend_valid_r;
  assign o_pend_qid = pend_qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (grant_take && (state_r != S_IDLE)) begin
      pend_valid_r <= 1'b1;
    end else if (pend_start) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_take && (state_r != S_IDLE)) begin
      pend_qid_r <= i_grant_qid;
    end
  end

  // result of a grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_result_valid <= 1'b0;
      o_result_used  <= 1'b0;
    end else begin
      o_result_valid <= i_grant_valid;
      o_result_used  <= grant_take;
    end
  end

  // Pops of the turn. A request is held until the queue manager accepts it, whatever
  // happens to the turn meanwhile. The next one is raised in the cycle that the answer
  // to the previous one arrives, so its room counts every packet taken before it.
  logic ack_taken;
  logic ack_refused;
  logic may_raise;
  logic pop_raise;
  logic block_taken;
  logic [7:0] ring_cells;

  assign ack_taken = i_sp_ack_valid && i_sp_ack.taken;
  assign ack_refused = i_sp_ack_valid && !i_sp_ack.taken;
  assign claimed_nxt = claimed_r + (ack_taken ? i_sp_ack.cells : '0);
  assign block_taken = claimed_nxt >= pkt_cells_t'(BLOCK_CELLS);
  assign ring_cells = {ring_n_r, 5'd0} - 8'(ring_n_r);
  assign may_raise = (state_r == S_RUN) && (pop_state_r == P_IDLE) && !pop_valid_r
      && (!ack_wait_r || ack_taken);
  assign pop_raise = may_raise && !aborting_r && i_may_pop && !block_taken
      && ((POPPED_CNT_W + 2)'(popped_count) + (POPPED_CNT_W + 2)'(resp_wait_r)
      + (POPPED_CNT_W + 2)'(ack_taken) < (POPPED_CNT_W + 2)'(POPPED_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_valid_r <= 1'b0;
      ack_wait_r  <= 1'b0;
      resp_wait_r <= '0;
    end else begin
      if (pop_raise) begin
        pop_valid_r <= 1'b1;
      end else if (i_sp_req_ready) begin
        pop_valid_r <= 1'b0;
      end
      if (pop_valid_r && i_sp_req_ready) begin
        ack_wait_r <= 1'b1;
      end else if (i_sp_ack_valid) begin
        ack_wait_r <= 1'b0;
      end
      resp_wait_r <= resp_wait_r + 2'(ack_taken) - 2'(i_sp_resp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_raise) begin
      pop_room_r <= ring_cells - claimed_nxt;
    end
  end

  // stop is not part of the held request: a pop accepted with it set takes nothing
  assign o_sp_req_valid = pop_valid_r;
  assign o_sp_req = '{qid: qid_r, room: pop_room_r};
  assign o_sp_stop = aborting_r || !i_may_pop;

  // the block four places ahead is taken early in the turn, off the path of the block write
  logic run_end;
  logic early_want;
  logic alloc_pend_r;

  assign run_end = (pop_state_r == P_STOP) && !pop_valid_r && !ack_wait_r && (resp_wait_r == '0)
      && (popped_count == '0) && walk_idle
      && ((unstaged == '0) || (!walk_drop && (issued == SLOT_W'(BLOCK_CELLS))));
  assign early_want = (state_r == S_RUN) && !run_end && !aborting_r && !broken_r
      && (ring_n_r <= RING_W'(BLK_AHEAD));
  assign o_alloc_want = (pop_state_r == P_ALLOC) || (state_r == S_ALLOC_HDR) || early_want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_pend_r <= 1'b0;
    end else if (o_alloc_want && !i_alloc_busy) begin
      alloc_pend_r <= 1'b1;
    end else if (i_alloc_done) begin
      alloc_pend_r <= 1'b0;
    end
  end

  // an aborted turn reads the rest of its packets and drops them
  assign walk = (state_r == S_RUN) || (state_r == S_AB_DROP);
  assign walk_drop = (state_r == S_AB_DROP) || aborting_r;

  // a block opens as soon as the segment is loaded and a buffer is free
  logic [RING_W-1:0] open_ring_n;

  assign open_block = ((state_r == S_LOAD_WAIT) && i_load_valid && !abandon_job_r)
      || (state_r == S_OPEN);
  assign open_ring_n = (state_r == S_OPEN) ? ring_n_r : i_load_entry.ring_n;

  sht_spill_walk u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         ((state_r == S_LOAD_WAIT) && i_load_valid),
      .i_load_unstaged(i_load_entry.unstaged),
      .i_load_chain   (i_load_entry.chain),
      .i_load_info    (i_load_entry.info),
      .i_open         (open_block),
      .i_desc_valid   (i_sp_resp_valid),
      .i_desc         (i_sp_resp.desc),
      .o_popped_count (popped_count),
      .i_walk         (walk),
      .i_drop         (walk_drop),
      .i_take         (state_r == S_RUN),
      .o_unstaged     (unstaged),
      .o_chain        (chain),
      .o_info         (info),
      .o_issued       (issued),
      .o_idle         (walk_idle),
      .o_spr_valid    (o_spr_valid),
      .i_spr_ready    (i_spr_ready),
      .o_spr_cell     (o_spr_cell),
      .i_spd_valid    (i_spd_valid),
      .i_spd_data     (i_spd_data),
      .i_spd_meta     (i_spd_meta),
      .i_hand         (state_r == S_HAND),
      .i_buffer       (buffer_r),
      .i_ahead_valid  (ring_n_r > RING_W'(BLK_AHEAD)),
      .i_ahead_blk    (ring_r[BLK_AHEAD]),
      .o_stage_we     (o_stage_we),
      .o_stage_addr   (o_stage_addr),
      .o_stage_data   (o_stage_data)
  );

  assign o_job_valid = state_r == S_HAND;
  assign o_job = '{qid: qid_r, blk: ring_r[0], buffer: buffer_r, count: issued};

  // segment state ops
  assign o_op_valid = (state_r == S_LOAD) || (state_r == S_STORE);
  assign o_op_kind = (state_r == S_STORE) ? OP_STORE : (abandon_job_r ? OP_ABANDON : OP_LOAD);
  assign o_op_store = '{
          unstaged: unstaged,
          chain: chain,
          info: info,
          ring: ring_r,
          ring_n: ring_n_r,
          broken: broken_r,
          t_popped: t_popped_r,
          pkts_popped: pkts_popped_r,
          handed: handed_r
      };

  assign o_abandon_take = ((state_r == S_IDLE) && !pend_valid_r && !grant_take && i_abandon_valid)
      || abandon_first || ((state_r == S_STORE) && i_op_ready && aborting_r);
  assign o_abandon_take_qid = ((state_r == S_STORE) && aborting_r) ? qid_r : i_abandon_qid;
  assign o_pick_take = o_abandon_take && !((state_r == S_STORE) && aborting_r);

  assign o_free_valid = state_r == S_AB_FREE;
  assign o_free_ring = ring_r;
  assign o_free_ring_n = ring_n_r;
  assign o_lost_blocks = (state_r != S_AB_LOST) ? 8'd0
      : (lost_r > (WD_W + 1)'(255)) ? 8'd255 : lost_r[7:0];
  assign o_abandoned = state_r == S_AB_START;
  assign o_abandoned_pkts = ab_pkts_r;

  // next state
  always_comb begin
    state_nxt = state_r;
    abandon_job_nxt = abandon_job_r;
    qid_nxt = qid_r;
    ring_nxt = ring_r;
    ring_n_nxt = ring_n_r;
    broken_nxt = broken_r;
    t_popped_nxt = t_popped_r;
    pkts_popped_nxt = pkts_popped_r;
    handed_nxt = handed_r;
    buffer_nxt = buffer_r;
    lost_nxt = lost_r;
    pop_state_nxt = pop_state_r;
    o_close_valid = 1'b0;

    case (state_r)
      S_IDLE: begin
        abandon_job_nxt = 1'b0;
        if (pend_valid_r) begin
          qid_nxt   = pend_qid_r;
          state_nxt = S_LOAD;
        end else if (grant_take) begin
          qid_nxt   = i_grant_qid;
          state_nxt = S_LOAD;
        end else if (i_abandon_valid) begin
          qid_nxt = i_abandon_qid;
          abandon_job_nxt = 1'b1;
          state_nxt = S_LOAD;
        end
      end
      S_LOAD: begin
        if (i_op_ready) begin
          state_nxt = S_LOAD_WAIT;
        end
      end
      S_LOAD_WAIT: begin
        if (i_load_valid) begin
          ring_nxt = i_load_entry.ring;
          ring_n_nxt = i_load_entry.ring_n;
          broken_nxt = i_load_entry.broken;
          t_popped_nxt = '0;
          pkts_popped_nxt = '0;
          handed_nxt = 1'b0;
          lost_nxt = (WD_W + 1)'(i_load_entry.wd) + (WD_W + 1)'(i_load_entry.inflight);
          state_nxt = abandon_job_r ? S_AB_START : S_OPEN;
        end
      end
      S_OPEN:  ;
      S_RUN: begin
        if (i_alloc_done && (pop_state_r != P_ALLOC)) begin
          if (i_alloc_ok) begin
            ring_nxt[ring_n_r] = i_alloc_blk;
            ring_n_nxt = ring_n_r + 1'b1;
          end else begin
            broken_nxt = 1'b1;
            o_close_valid = 1'b1;
          end
        end
        if (run_end && !alloc_pend_r) begin
          // no allocation is pending here, so the ring is settled
          if (aborting_r || (issued == '0)) begin
            state_nxt = S_STORE;
          end else if (!broken_r && (ring_n_r <= RING_W'(BLK_AHEAD))) begin
            state_nxt = S_ALLOC_HDR;
          end else begin
            state_nxt = S_HAND;
          end
        end
      end
      S_ALLOC_HDR: begin
        if (i_alloc_done) begin
          if (i_alloc_ok) begin
            ring_nxt[ring_n_r] = i_alloc_blk;
            ring_n_nxt = ring_n_r + 1'b1;
          end else begin
            broken_nxt = 1'b1;
            o_close_valid = 1'b1;
          end
          state_nxt = S_HAND;
        end
      end
      S_HAND: begin
        if (i_job_ready) begin
          for (int i = 0; i < RING_SLOTS - 1; i++) begin
            ring_nxt[i] = ring_r[i+1];
          end
          ring_nxt[RING_SLOTS-1] = '0;
          ring_n_nxt = ring_n_r - 1'b1;
          handed_nxt = 1'b1;
          state_nxt = S_STORE;
        end
      end
      S_STORE: begin
        if (i_op_ready) begin
          if (aborting_r) begin
            abandon_job_nxt = 1'b1;
            state_nxt = S_LOAD;
          end else if (abandon_first) begin
            qid_nxt = i_abandon_qid;
            abandon_job_nxt = 1'b1;
            state_nxt = S_LOAD;
          end else if (pend_valid_r) begin
            qid_nxt   = pend_qid_r;
            state_nxt = S_LOAD;
          end else begin
            state_nxt = S_IDLE;
          end
        end
      end
      S_AB_START: begin
        state_nxt = S_AB_DROP;
      end
      S_AB_DROP: begin
        if ((unstaged == '0) && walk_idle) begin
          state_nxt = (ring_n_r != '0) ? S_AB_FREE : S_AB_LOST;
        end
      end
      S_AB_FREE: begin
        if (i_free_ready) begin
          state_nxt = S_AB_LOST;
        end
      end
      S_AB_LOST: begin
        lost_nxt = lost_r - (WD_W + 1)'(o_lost_blocks);
        if (lost_r <= (WD_W + 1)'(255)) begin
          state_nxt = S_IDLE;
        end
      end
      default: state_nxt = S_IDLE;
    endcase

    if (open_block) begin
      pop_state_nxt = P_IDLE;
      if (open_ring_n == '0) begin
        o_close_valid = 1'b1;
        state_nxt = S_STORE;
      end else if (i_buffer_free != 2'b00) begin
        buffer_nxt = !i_buffer_free[0];
        state_nxt  = S_RUN;
      end
    end

    // answers to the pops of the turn
    if (ack_taken) begin
      t_popped_nxt = t_popped_r + CELL_CNT_W'(i_sp_ack.cells);
      pkts_popped_nxt = pkts_popped_r + 1'b1;
    end
    if (state_r == S_RUN) begin
      case (pop_state_r)
        P_IDLE: begin
          if (ack_refused) begin
            if (aborting_r || i_sp_ack.stopped || i_sp_ack.empty) begin
              pop_state_nxt = P_STOP;
            end else if (i_sp_ack.lossless) begin
              o_close_valid = 1'b1;
              pop_state_nxt = P_STOP;
            end else if (!broken_r && (ring_n_r != RING_W'(RING_SLOTS))) begin
              pop_state_nxt = P_ALLOC;
            end else begin
              o_close_valid = 1'b1;
              pop_state_nxt = P_STOP;
            end
          end else if (may_raise && (aborting_r || !i_may_pop || block_taken)) begin
            pop_state_nxt = P_STOP;
          end
        end
        P_ALLOC: begin
          if (i_alloc_done) begin
            if (i_alloc_ok) begin
              ring_nxt[ring_n_r] = i_alloc_blk;
              ring_n_nxt = ring_n_r + 1'b1;
              pop_state_nxt = P_IDLE;
            end else begin
              o_close_valid = 1'b1;
              pop_state_nxt = P_STOP;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // claimed cells of the open block, starting with those carried from the last turn
  always_ff @(posedge i_clk) begin
    if (open_block) begin
      claimed_r <= (state_r == S_OPEN) ? unstaged : i_load_entry.unstaged;
    end else begin
      claimed_r <= claimed_nxt;
    end
  end

  // the abandoned queue also ends its turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      aborting_r <= 1'b0;
      pop_state_r <= P_STOP;
      abandon_job_r <= 1'b0;
    end else begin
      pop_state_r <= pop_state_nxt;
      abandon_job_r <= abandon_job_nxt;
      state_r <= state_nxt;
      if (state_nxt == S_IDLE || abandon_job_nxt || pend_start) begin
        aborting_r <= 1'b0;
      end else if (i_abort && !abandon_job_r) begin
        aborting_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    qid_r <= qid_nxt;
    ring_r <= ring_nxt;
    ring_n_r <= ring_n_nxt;
    broken_r <= broken_nxt;
    t_popped_r <= t_popped_nxt;
    pkts_popped_r <= pkts_popped_nxt;
    handed_r <= handed_nxt;
    buffer_r <= buffer_nxt;
    lost_r <= lost_nxt;
    if (state_r == S_LOAD_WAIT && i_load_valid) begin
      ab_pkts_r <= i_load_entry.pkts;
    end
  end

`ifndef SYNTHESIS
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_sp_req_valid && !i_sp_req_ready) |=> o_sp_req_valid && $stable(
      o_sp_req
  ))
  else $error("sht_spill_turn: pop request withdrawn or changed before it was accepted");
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_ack_valid |-> ack_wait_r && (i_sp_ack.qid == qid_r))
  else $error("sht_spill_turn: answer to a pop that was not raised");
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_resp_valid |-> (resp_wait_r != '0) && (i_sp_resp.qid == qid_r))
  else $error("sht_spill_turn: descriptor of a pop that was not taken");
  a_taken_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_taken |-> (i_sp_ack.cells != '0) && !i_sp_ack.lossless)
  else $error("sht_spill_turn: the queue manager took an empty or lossless head");
  a_one_pop_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid_r |-> !ack_wait_r);
`endif

endmodule
