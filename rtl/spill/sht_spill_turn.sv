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
    output logic                  o_cont_want,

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
    // only the t count of the counts shared with other ops is read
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
    output cell_cnt_t                  o_abandoned_pkts,

    // cells read for a block, released to admission before its hand-off
    output logic       o_rel_valid,
    input  logic       i_rel_ready,
    output spill_rel_t o_rel,

    // refill commits
    input logic i_done_valid,
    input qid_t i_done_qid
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
  logic ab_cross;
  logic [2:0] cross_r;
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
  cell_cnt_t t_low_r;
  logic cont_r;
  logic cont_want_r;
  logic cont_use;
  logic store_done;
  logic stop_seen_r;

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
  logic ack_taken;
  logic ack_refused;

  // read release
  logic rel_flush;
  logic rel_pending;
  owed_t owed;
  // read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  pkt_cells_t tally_left;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // A grant of the queue in its turn continues the turn into its next block. The
  // turn asks for one only while a lower bound of T holds a further block, and takes
  // none while an abandon waits, so the abandon still waits for one turn at most.
  logic cont_take;

  assign cont_take = (state_r == S_RUN) && (i_grant_qid == qid_r) && cont_want_r && !aborting_r
      && !broken_r && !i_abandon_valid;
  assign grant_take = i_grant_valid && i_work[i_grant_qid] && !pend_valid_r && !cont_r
      && ((state_r == S_IDLE) || (i_grant_qid != qid_r) || cont_take);

  // A picked abandon goes ahead of a kept grant when a turn ends, so it waits for one turn
  // at most while refill holds the queue's reads. A kept grant of the same queue goes first,
  // and its turn is aborted.
  assign store_end = store_done && !aborting_r && !cont_use;
  assign abandon_first = store_end && i_abandon_valid
      && !(pend_valid_r && (pend_qid_r == i_abandon_qid));
  assign pend_start = ((state_r == S_IDLE) || (store_end && !abandon_first)) && pend_valid_r;
  assign o_pend_valid = pend_valid_r || cont_r;
  assign o_pend_qid = cont_r ? qid_r : pend_qid_r;
  assign o_cont_want = cont_want_r;

  // An idle engine takes a picked abandon first and keeps the grant of the same cycle, so
  // the abandon does not wait on the grant's queue lookup.
  logic idle_abandon;

  assign idle_abandon = (state_r == S_IDLE) && i_abandon_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (grant_take && (((state_r != S_IDLE) && (i_grant_qid != qid_r)) || idle_abandon))
    begin
      pend_valid_r <= 1'b1;
    end else if (pend_start) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_take && ((state_r != S_IDLE) || idle_abandon)) begin
      pend_qid_r <= i_grant_qid;
    end
  end

  // a continuation is used at the store of a full block, and dropped at any other store
  assign store_done = (state_r == S_STORE) && i_op_ready && !rel_pending;
  assign cont_use   = cont_r && (issued == SLOT_W'(BLOCK_CELLS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cont_r <= 1'b0;
    end else if (grant_take && (state_r != S_IDLE) && (i_grant_qid == qid_r)) begin
      cont_r <= 1'b1;
    end else if (store_done) begin
      cont_r <= 1'b0;
    end
  end

  // T less the cells taken since the load, with the appends since left out
  logic [CELL_CNT_W:0] cont_cells;
  logic cont_want_nxt;

  assign cont_cells = (CELL_CNT_W + 1)'(t_low_r) + (CELL_CNT_W + 1)'(claimed_r);
  assign cont_want_nxt = (state_r == S_RUN) && !cont_r && !pend_valid_r && !aborting_r && !i_abort
      && !broken_r && !stop_seen_r && i_may_pop && !i_abandon_valid
      && (cont_cells >= (CELL_CNT_W + 1)'(2 * BLOCK_CELLS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cont_want_r <= 1'b0;
    end else begin
      cont_want_r <= cont_want_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_seen_r <= 1'b0;
    end else if ((state_r == S_LOAD_WAIT) && i_load_valid) begin
      stop_seen_r <= 1'b0;
    end else if (o_close_valid || ((state_r == S_RUN) && !i_may_pop)) begin
      stop_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == S_LOAD_WAIT) && i_load_valid) begin
      t_low_r <= i_load_entry.t_cells;
    end else if (ack_taken) begin
      t_low_r <= (t_low_r > CELL_CNT_W'(i_sp_ack.cells)) ? t_low_r - CELL_CNT_W'(i_sp_ack.cells)
          : '0;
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
  // With a continuation the pops go on into the next block.
  logic may_raise;
  logic pop_raise;
  logic block_taken;
  logic [7:0] ring_cells;

  assign ack_taken = i_sp_ack_valid && i_sp_ack.taken;
  assign ack_refused = i_sp_ack_valid && !i_sp_ack.taken;
  assign claimed_nxt = claimed_r + (ack_taken ? i_sp_ack.cells : '0);
  assign block_taken = claimed_nxt >= (cont_r ? pkt_cells_t'(2 * BLOCK_CELLS)
      : pkt_cells_t'(BLOCK_CELLS));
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
  logic cont_end;
  logic block_end;

  assign run_end = (pop_state_r == P_STOP) && !pop_valid_r && !ack_wait_r && (resp_wait_r == '0)
      && (popped_count == '0) && walk_idle
      && ((unstaged == '0) || (!walk_drop && (issued == SLOT_W'(BLOCK_CELLS))));

  // a continued block ends when its cells have landed, with later pops still in flight
  assign cont_end = cont_r && !walk_drop && (issued == SLOT_W'(BLOCK_CELLS)) && walk_idle
      && (pop_state_r != P_ALLOC);
  assign block_end = run_end || cont_end;
  assign early_want = (state_r == S_RUN) && !block_end && !aborting_r && !broken_r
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

  // a block leaves only once admission has taken the release of its cells
  assign o_job_valid = (state_r == S_HAND) && !rel_pending;
  assign o_job = '{qid: qid_r, blk: ring_r[0], buffer: buffer_r, count: issued};

  // The sums go out once the block's reads are over: while its header block is
  // allocated or in the hand-off, at a store without a block, or at the end of an
  // abandon's drop. No read is made in those states.
  assign rel_flush = (state_r == S_ALLOC_HDR) || (state_r == S_HAND) || (state_r == S_STORE)
      || ((state_r == S_AB_DROP) && (unstaged == '0) && walk_idle);

  sht_spill_tally u_tally (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         ((state_r == S_LOAD_WAIT) && i_load_valid),
      .i_load_unstaged(i_load_entry.unstaged),
      .i_load_owed    (i_load_entry.owed),
      .i_desc_valid   (i_sp_resp_valid),
      .i_desc_cells   (i_sp_resp.desc.cells),
      .i_desc_charge  (i_sp_resp.desc.charge),
      .i_desc_pool    (i_sp_resp.desc.pool),
      .i_read         (o_spr_valid && i_spr_ready),
      .i_qid          (qid_r),
      .i_flush        (rel_flush),
      .o_rel_valid    (o_rel_valid),
      .i_rel_ready    (i_rel_ready),
      .o_rel          (o_rel),
      .o_pending      (rel_pending),
      .o_owed         (owed),
      .o_left         (tally_left)
  );

  // segment state ops
  assign o_op_valid = (state_r == S_LOAD) || ((state_r == S_STORE) && !rel_pending);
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
          handed: handed_r,
          owed: owed
      };

  assign o_abandon_take = ((state_r == S_IDLE) && !pend_valid_r && i_abandon_valid)
      || abandon_first || (store_done && aborting_r && !cont_use);
  assign o_abandon_take_qid = ((state_r == S_STORE) && aborting_r) ? qid_r : i_abandon_qid;
  assign o_pick_take = o_abandon_take && !((state_r == S_STORE) && aborting_r);

  // Refill commits that reach the engine after the abandon has read the queue's state
  // return their blocks, so they are taken off the blocks counted lost.
  assign ab_cross = abandon_job_r && i_done_valid && (i_done_qid == qid_r)
      && (((state_r == S_LOAD) && i_op_ready) || (state_r == S_LOAD_WAIT)
      || (state_r == S_AB_START) || (state_r == S_AB_DROP) || (state_r == S_AB_FREE));

  always_ff @(posedge i_clk) begin
    if (state_r == S_LOAD) begin
      cross_r <= 3'(ab_cross);
    end else if (state_r == S_LOAD_WAIT) begin
      cross_r <= cross_r + 3'(ab_cross);
    end
  end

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
        end else if (i_abandon_valid) begin
          qid_nxt = i_abandon_qid;
          abandon_job_nxt = 1'b1;
          state_nxt = S_LOAD;
        end else if (grant_take) begin
          qid_nxt   = i_grant_qid;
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
          lost_nxt = (WD_W + 1)'(i_load_entry.wd) + (WD_W + 1)'(i_load_entry.inflight)
              - (WD_W + 1)'(cross_r) - (WD_W + 1)'(ab_cross);
          state_nxt = abandon_job_r ? S_AB_DROP : S_OPEN;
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
        if (block_end && !alloc_pend_r) begin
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
        if (i_job_ready && !rel_pending) begin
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
        if (store_done) begin
          t_popped_nxt = '0;
          pkts_popped_nxt = '0;
          handed_nxt = 1'b0;
          if (cont_use) begin
            state_nxt = S_OPEN;
          end else if (aborting_r) begin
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
      // the rest of a part-read packet is read, dropped and released before the report
      S_AB_DROP: begin
        lost_nxt = lost_r - (WD_W + 1)'(ab_cross);
        if ((unstaged == '0) && walk_idle && !rel_pending) begin
          state_nxt = S_AB_START;
        end
      end
      S_AB_START: begin
        lost_nxt  = lost_r - (WD_W + 1)'(ab_cross);
        state_nxt = (ring_n_r != '0) ? S_AB_FREE : S_AB_LOST;
      end
      S_AB_FREE: begin
        lost_nxt = lost_r - (WD_W + 1)'(ab_cross);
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

    // a continued block after a close only finishes the packets already popped
    if (open_block) begin
      pop_state_nxt = ((state_r == S_OPEN) && stop_seen_r) ? P_STOP : P_IDLE;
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
      t_popped_nxt = t_popped_nxt + CELL_CNT_W'(i_sp_ack.cells);
      pkts_popped_nxt = pkts_popped_nxt + 1'b1;
    end

    // A refusal outside S_RUN answers a pop of a continuation. A lossless head closes
    // the queue at once, and any other refused pop is raised again in the next block.
    if ((state_r != S_RUN) && ack_refused && i_sp_ack.lossless && !aborting_r) begin
      o_close_valid = 1'b1;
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

  // claimed cells of the open block, starting with those carried from the last block
  always_ff @(posedge i_clk) begin
    if (open_block) begin
      claimed_r <= (state_r == S_OPEN) ? claimed_nxt - pkt_cells_t'(issued) : i_load_entry.unstaged;
    end else begin
      claimed_r <= claimed_nxt;
    end
  end

  // The abandoned queue also ends its turn. An idle engine still shows the queue of its last
  // turn, so an abort is taken only from the load of the next turn on.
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
      if ((state_r == S_IDLE) || (state_nxt == S_IDLE) || abandon_job_nxt || pend_start) begin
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
  a_turn_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (store_done && !cont_use) |-> !pop_valid_r && !ack_wait_r && (resp_wait_r == '0)
      && (popped_count == '0))
  else $error("sht_spill_turn: turn stored with a popped packet not staged");
  a_one_straddle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!walk_drop && (issued == SLOT_W'(BLOCK_CELLS)) && (unstaged != '0) && (popped_count != '0))
      |-> cont_r || (state_r == S_OPEN))
  else $error("sht_spill_turn: a packet waits behind a full block with no continuation");
  a_claimed_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == S_OPEN) && !aborting_r && !pop_valid_r && !ack_wait_r && (resp_wait_r == '0)
      && (popped_count == '0)) |-> (claimed_nxt - pkt_cells_t'(issued) == unstaged))
  else $error("sht_spill_turn: cells carried into the next block differ from those unstaged");
  a_open_holds_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (open_block && (open_ring_n == '0) && (state_r == S_OPEN)) |-> (unstaged == '0)
      && (popped_count == '0) && (resp_wait_r == '0) && !ack_wait_r)
  else $error("sht_spill_turn: popped cells with no block allocated to hold them");
  a_cross_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ab_cross && (state_r != S_LOAD) && (state_r != S_LOAD_WAIT)) |-> (lost_r != '0))
  else $error("sht_spill_turn: a refill commit after an abandon with no block counted lost");
  a_cross_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == S_LOAD_WAIT) && i_load_valid && abandon_job_r)
      |-> ((WD_W + 1)'(i_load_entry.wd) >= (WD_W + 1)'(cross_r) + (WD_W + 1)'(ab_cross)))
  else $error("sht_spill_turn: more refill commits after an abandon than written blocks");
  // At the store of a continued block a descriptor may arrive that the tally takes before the
  // walk, which takes packets only while the turn runs, so only the last store is compared.
  a_tally_follows_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (store_done && !cont_use) |-> (tally_left == unstaged))
  else $error("sht_spill_turn: read tally and walk disagree on the cells left");
  a_released_at_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_done |-> !rel_pending)
  else $error("sht_spill_turn: turn stored with reads not released");
  a_cont_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cont_r |-> !pend_valid_r)
  else $error("sht_spill_turn: continuation and a pending grant together");
  // a grant of the picked queue is never taken, so it is never kept beside its abandon
  a_abandon_no_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abandon_valid |-> !i_work[i_abandon_qid])
  else $error("sht_spill_turn: work shown for the queue of a picked abandon");
  a_cont_full_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cont_r && (claimed_r > pkt_cells_t'(BLOCK_CELLS)) && (state_r == S_STORE)
      && (popped_count != '0)) |-> cont_use)
  else $error("sht_spill_turn: pops past a block that was not filled");
`endif

endmodule
