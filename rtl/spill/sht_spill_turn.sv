module sht_spill_turn
  import sht_pkg::*;
  import sht_cellbuf_pkg::cell_link_t;
  import sht_spill_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] i_lossless,
    input logic                                i_commit,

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

    // head of T
    output logic     o_sp_req_valid,
    input  logic     i_sp_req_ready,
    output sp_req_t  o_sp_req,
    input  logic     i_sp_resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sp_resp_t i_sp_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // spill read of the cell buffer
    output logic                         o_spr_valid,
    input  logic                         i_spr_ready,
    output cell_id_t                     o_spr_cell,
    input  logic                         i_spd_valid,
    input  logic       [CELL_DATA_W-1:0] i_spd_data,
    // the end of a packet is known from its cell count, the flag is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_link_t                   i_spd_meta,
    /* verilator lint_on UNUSEDSIGNAL */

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

  localparam int unsigned RD_MAX = 7;
  localparam int unsigned RD_W = 3;

  typedef enum logic [4:0] {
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

  // pops run ahead of the walk, one packet at most
  typedef enum logic [2:0] {
    H_IDLE,
    H_PEEK,
    H_PEEK_WAIT,
    H_ALLOC,
    H_POP,
    H_STOP
  } head_state_e;

  // tag of each outstanding spill read
  typedef struct packed {
    logic first;
    logic drop;
    logic eop;
    pkt_info_t info;
  } rd_tag_t;

  state_e state_r;
  state_e state_nxt;
  logic abandon_job_r;
  logic abandon_job_nxt;
  qid_t qid_r;
  qid_t qid_nxt;
  logic aborting_r;

  // segment context of the queue
  pkt_cells_t unstaged_r;
  pkt_cells_t unstaged_nxt;
  pair_t pair_r;
  pair_t pair_nxt;
  logic half_r;
  logic half_nxt;
  pair_t link_r;
  pair_t link_nxt;
  logic link_ok_r;
  logic link_ok_nxt;
  logic link_wait_r;
  logic link_wait_nxt;
  pkt_info_t info_r;
  pkt_info_t info_nxt;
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

  // open block
  logic buffer_r;
  logic buffer_nxt;
  logic [SLOT_W-1:0] issued_r;
  logic [SLOT_W-1:0] issued_nxt;
  logic [SLOT_W-1:0] landed_r;
  logic [SLOT_W-1:0] landed_nxt;
  logic [BLOCK_CELLS-1:0][SLOT_ENTRY_W-1:0] entry_r;
  logic [BLOCK_CELLS-1:0][SLOT_ENTRY_W-1:0] entry_nxt;

  // head of T and the packet popped ahead
  head_state_e head_r;
  head_state_e head_nxt;
  desc_t desc_r;
  desc_t desc_nxt;
  desc_t next_desc_r;
  desc_t next_desc_nxt;
  logic next_valid_r;
  logic next_valid_nxt;
  logic take_next;
  logic commit_seen_r;
  logic [WD_W:0] lost_r;
  logic [WD_W:0] lost_nxt;
  cell_cnt_t ab_pkts_r;

  assign o_busy = state_r != S_IDLE;
  assign o_active_valid = state_r != S_IDLE;
  assign o_active_qid = qid_r;

  // A grant that arrives during a turn is kept for the next turn, which then starts
  // straight after the store instead of waiting for the arbiter to come round again.
  logic pend_valid_r;
  qid_t pend_qid_r;
  logic grant_take;
  logic pend_start;

  assign grant_take = i_grant_valid && i_work[i_grant_qid] && !pend_valid_r
      && ((state_r == S_IDLE) || (i_grant_qid != qid_r));
  assign pend_start = ((state_r == S_IDLE) || ((state_r == S_STORE) && i_op_ready && !aborting_r))
      && pend_valid_r;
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

  // spill reads
  logic rd_load;
  logic spr_valid_r;
  cell_id_t spr_cell_r;
  logic [RD_W:0] rd_out_r;
  logic walk;
  logic walk_drop;
  // read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  rd_tag_t tag_head;
  rd_tag_t tag_in;
  logic last_cell;

  // an aborted turn reads the rest of its packets and drops them
  assign walk = (state_r == S_RUN) || (state_r == S_AB_DROP);
  assign walk_drop = (state_r == S_AB_DROP) || aborting_r;
  assign last_cell = unstaged_r == pkt_cells_t'(1);

  // a link that arrives this cycle is used at once
  logic  link_arrive;
  pair_t cur_pair;

  assign link_arrive = i_spd_valid && tag_head.first && link_wait_r;
  assign cur_pair = link_wait_r ? i_spd_meta.next : pair_r;
  assign rd_load = walk && (unstaged_r != '0) && (!link_wait_r || link_arrive)
      && (rd_out_r < (RD_W + 1)'(RD_MAX)) && (!spr_valid_r || i_spr_ready)
      && (walk_drop || (issued_r != SLOT_W'(BLOCK_CELLS)));
  assign take_next = (state_r == S_RUN) && next_valid_r && (unstaged_r == '0);

  // only the first cell of a pair with a successor in the packet brings a link
  logic link_wanted;

  assign link_wanted = !half_r && (unstaged_r > (cur_pair.two ? pkt_cells_t'(2) : pkt_cells_t'(1)));
  assign tag_in = '{first: link_wanted, drop: walk_drop, eop: last_cell, info: info_r};

  // A read goes out in the cycle it is loaded and waits in the register only while the
  // cell buffer is not ready. This saves a cycle on every link, which bounds the walk.
  cell_id_t rd_cell;

  assign rd_cell = half_r ? cur_pair.c1 : cur_pair.c0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spr_valid_r <= 1'b0;
      rd_out_r <= '0;
    end else begin
      if (spr_valid_r) begin
        if (i_spr_ready) begin
          spr_valid_r <= rd_load;
        end
      end else begin
        spr_valid_r <= rd_load && !i_spr_ready;
      end
      rd_out_r <= rd_out_r + (RD_W + 1)'(rd_load) - (RD_W + 1)'(i_spd_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (spr_valid_r ? i_spr_ready : !i_spr_ready) begin
      spr_cell_r <= rd_cell;
    end
  end

  assign o_spr_valid = spr_valid_r || rd_load;
  assign o_spr_cell  = spr_valid_r ? spr_cell_r : rd_cell;

  sht_fifo #(
      .DEPTH(RD_MAX + 1),
      .WIDTH($bits(rd_tag_t))
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_load),
      .i_data (tag_in),
      .o_full (),
      .i_pop  (i_spd_valid),
      .o_data (tag_head),
      .o_empty(tag_empty),
      .o_count()
  );

  // landed cells
  logic [SLOT_W-1:0] land_slot;

  assign land_slot = landed_r + 1'b1;
  assign o_stage_we = (i_spd_valid && !tag_head.drop) || (state_r == S_HAND);
  assign o_stage_addr = (state_r == S_HAND) ? {buffer_r, SLOT_W'(0)} : {buffer_r, land_slot};

  // header slot
  logic [CELL_DATA_W-1:0] header;
  logic ahead_valid;

  assign ahead_valid = ring_n_r > RING_W'(BLK_AHEAD);

  always_comb begin
    header = '0;
    header[4:0] = issued_r;
    header[5] = ahead_valid;
    header[25:6] = ahead_valid ? ring_r[BLK_AHEAD] : '0;
    for (int i = 1; i <= BLOCK_CELLS; i++) begin
      header[SLOT_ENTRY_W*i+17+:SLOT_ENTRY_W] = entry_r[i-1];
    end
  end

  assign o_stage_data = (state_r == S_HAND) ? header : i_spd_data;

  assign o_job_valid = state_r == S_HAND;
  assign o_job = '{qid: qid_r, blk: ring_r[0], buffer: buffer_r, count: issued_r};

  // room in the open block after the packets already popped
  logic [SLOT_W-1:0] space;
  logic block_taken;
  logic head_lossless;
  port_t head_port;

  assign space = SLOT_W'(BLOCK_CELLS) - issued_r;
  assign block_taken = (8'(unstaged_r) + (next_valid_r ? 8'(next_desc_r.cells) : 8'd0)) >= 8'(space);

  // the mode is sampled a cycle early, and a commit in between sends the engine back to the peek
  logic head_lossless_r;

  assign head_port = desc_nxt.iclass[ICLASS_W-1-:PORT_W];
  assign head_lossless = head_lossless_r;

  always_ff @(posedge i_clk) begin
    head_lossless_r <= desc_nxt.lossless || ((head_port < PORT_W'(NUM_PORTS))
        && i_lossless[head_port][desc_nxt.iclass[PRIO_W-1:0]]);
  end

  // the fit of the head is compared on the next values and registered, off the request path
  logic fits_r;
  logic [SLOT_W-1:0] space_nxt;
  logic [RING_W-1:0] ring_after_nxt;
  logic [7:0] room_nxt;

  assign space_nxt = SLOT_W'(BLOCK_CELLS) - issued_nxt;
  assign ring_after_nxt = ring_n_nxt - 1'b1;
  assign room_nxt = 8'(space_nxt) - 8'(unstaged_nxt) + {ring_after_nxt, 5'd0} - 8'(ring_after_nxt);

  always_ff @(posedge i_clk) begin
    fits_r <= 8'(desc_nxt.cells) <= room_nxt;
  end

  // queue manager requests
  assign o_sp_req_valid = (head_r == H_PEEK) || ((head_r == H_POP) && !commit_seen_r && !i_commit
      && !head_lossless && !aborting_r && i_may_pop && !next_valid_r && fits_r);
  assign o_sp_req = '{pop: head_r == H_POP, qid: qid_r};

  // the block four places ahead is taken early in the turn, off the path of the block write
  logic run_end;
  logic early_want;
  logic alloc_pend_r;

  assign run_end = (head_r == H_STOP) && !next_valid_r && (rd_out_r == '0) && !spr_valid_r
      && ((unstaged_r == '0) || (!walk_drop && (issued_r == SLOT_W'(BLOCK_CELLS))));
  assign early_want = (state_r == S_RUN) && !run_end && !aborting_r && !broken_r
      && (ring_n_r <= RING_W'(BLK_AHEAD));
  assign o_alloc_want = (head_r == H_ALLOC) || (state_r == S_ALLOC_HDR) || early_want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_pend_r <= 1'b0;
    end else if (o_alloc_want && !i_alloc_busy) begin
      alloc_pend_r <= 1'b1;
    end else if (i_alloc_done) begin
      alloc_pend_r <= 1'b0;
    end
  end

  // segment state ops
  assign o_op_valid = (state_r == S_LOAD) || (state_r == S_STORE);
  assign o_op_kind = (state_r == S_STORE) ? OP_STORE : (abandon_job_r ? OP_ABANDON : OP_LOAD);
  assign o_op_store = '{
          unstaged: unstaged_r,
          chain: '{pair: pair_r, half: half_r, link: link_r},
          info: info_r,
          ring: ring_r,
          ring_n: ring_n_r,
          broken: broken_r,
          t_popped: t_popped_r,
          pkts_popped: pkts_popped_r,
          handed: handed_r
      };

  assign o_abandon_take = ((state_r == S_IDLE) && !pend_valid_r && !grant_take && i_abandon_valid)
      || ((state_r == S_STORE) && i_op_ready && aborting_r);
  assign o_abandon_take_qid = (state_r == S_IDLE) ? i_abandon_qid : qid_r;

  assign o_free_valid = state_r == S_AB_FREE;
  assign o_free_ring = ring_r;
  assign o_free_ring_n = ring_n_r;
  assign o_lost_blocks = (state_r != S_AB_LOST) ? 8'd0
      : (lost_r > (WD_W + 1)'(255)) ? 8'd255 : lost_r[7:0];
  assign o_abandoned = state_r == S_AB_START;
  assign o_abandoned_pkts = ab_pkts_r;

  // a block opens as soon as the segment is loaded and a buffer is free
  logic open_block;
  logic [RING_W-1:0] open_ring_n;

  assign open_block = ((state_r == S_LOAD_WAIT) && i_load_valid && !abandon_job_r)
      || (state_r == S_OPEN);
  assign open_ring_n = (state_r == S_OPEN) ? ring_n_r : i_load_entry.ring_n;

  // next state
  always_comb begin
    state_nxt = state_r;
    abandon_job_nxt = abandon_job_r;
    qid_nxt = qid_r;
    unstaged_nxt = unstaged_r;
    pair_nxt = pair_r;
    half_nxt = half_r;
    link_nxt = link_r;
    link_ok_nxt = link_ok_r;
    link_wait_nxt = link_wait_r;
    info_nxt = info_r;
    ring_nxt = ring_r;
    ring_n_nxt = ring_n_r;
    broken_nxt = broken_r;
    t_popped_nxt = t_popped_r;
    pkts_popped_nxt = pkts_popped_r;
    handed_nxt = handed_r;
    buffer_nxt = buffer_r;
    issued_nxt = issued_r;
    landed_nxt = landed_r;
    entry_nxt = entry_r;
    desc_nxt = desc_r;
    next_desc_nxt = next_desc_r;
    head_nxt = head_r;
    next_valid_nxt = next_valid_r;
    lost_nxt = lost_r;
    o_close_valid = 1'b0;

    // chain walk: the link of a pair comes with its first cell
    if (i_spd_valid) begin
      if (tag_head.first) begin
        if (link_wait_r) begin
          pair_nxt = i_spd_meta.next;
          link_wait_nxt = 1'b0;
        end else begin
          link_nxt = i_spd_meta.next;
          link_ok_nxt = 1'b1;
        end
      end
      if (!tag_head.drop) begin
        landed_nxt = land_slot;
        entry_nxt[landed_r] = slot_entry(tag_head.eop, i_spd_meta.last_bytes[5:0], tag_head.info);
      end
    end
    if (take_next) begin
      unstaged_nxt = next_desc_r.cells;
      pair_nxt = next_desc_r.head;
      half_nxt = 1'b0;
      link_ok_nxt = 1'b0;
      link_wait_nxt = 1'b0;
      info_nxt = '{mark: next_desc_r.mark, err: next_desc_r.err, iclass: next_desc_r.iclass};
      next_valid_nxt = 1'b0;
    end
    if (rd_load) begin
      unstaged_nxt = unstaged_r - 1'b1;
      if (!walk_drop) begin
        issued_nxt = issued_r + 1'b1;
      end
      if (!half_r && cur_pair.two && !last_cell) begin
        half_nxt = 1'b1;
      end else if (!last_cell) begin
        half_nxt = 1'b0;
        if (link_ok_nxt) begin
          pair_nxt = link_nxt;
          link_ok_nxt = 1'b0;
        end else begin
          link_wait_nxt = 1'b1;
        end
      end
    end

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
          unstaged_nxt = i_load_entry.unstaged;
          pair_nxt = i_load_entry.chain.pair;
          half_nxt = i_load_entry.chain.half;
          link_nxt = i_load_entry.chain.link;
          link_ok_nxt = i_load_entry.chain.half;
          link_wait_nxt = 1'b0;
          info_nxt = i_load_entry.info;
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
        if (i_alloc_done && (head_r != H_ALLOC)) begin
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
          if (aborting_r || (issued_r == '0)) begin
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
        if ((unstaged_r == '0) && !rd_load && (rd_out_r == '0) && !spr_valid_r) begin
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
      issued_nxt = '0;
      landed_nxt = '0;
      entry_nxt = '0;
      head_nxt = H_IDLE;
      next_valid_nxt = 1'b0;
      if (open_ring_n == '0) begin
        o_close_valid = 1'b1;
        state_nxt = S_STORE;
      end else if (i_buffer_free != 2'b00) begin
        buffer_nxt = !i_buffer_free[0];
        state_nxt  = S_RUN;
      end
    end

    // head of T, during a turn
    if (state_r == S_RUN) begin
      case (head_r)
        H_IDLE: begin
          if (aborting_r || !i_may_pop || block_taken) begin
            head_nxt = H_STOP;
          end else begin
            head_nxt = H_PEEK;
          end
        end
        H_PEEK: begin
          if (i_sp_req_ready) begin
            head_nxt = H_PEEK_WAIT;
          end
        end
        H_PEEK_WAIT: begin
          if (i_sp_resp_valid && !i_sp_resp.pop) begin
            desc_nxt = i_sp_resp.desc;
            head_nxt = i_sp_resp.empty ? H_STOP : H_POP;
          end
        end
        H_ALLOC: begin
          if (i_alloc_done) begin
            if (i_alloc_ok) begin
              ring_nxt[ring_n_r] = i_alloc_blk;
              ring_n_nxt = ring_n_r + 1'b1;
              head_nxt = H_POP;
            end else begin
              o_close_valid = 1'b1;
              head_nxt = H_STOP;
            end
          end
        end
        H_POP: begin
          // a commit between the peek and the pop may change the class mode
          if (aborting_r || !i_may_pop) begin
            head_nxt = H_STOP;
          end else if (commit_seen_r || i_commit) begin
            head_nxt = H_PEEK;
          end else if (head_lossless) begin
            o_close_valid = 1'b1;
            head_nxt = H_STOP;
          end else if (next_valid_r) begin
            head_nxt = H_POP;
          end else if (!fits_r) begin
            if (!broken_r && (ring_n_r != RING_W'(RING_SLOTS))) begin
              head_nxt = H_ALLOC;
            end else begin
              o_close_valid = 1'b1;
              head_nxt = H_STOP;
            end
          end else if (i_sp_req_ready) begin
            next_valid_nxt = 1'b1;
            next_desc_nxt = desc_r;
            t_popped_nxt = t_popped_r + CELL_CNT_W'(desc_r.cells);
            pkts_popped_nxt = pkts_popped_r + 1'b1;
            head_nxt = H_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // the abandoned queue also ends its turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      aborting_r <= 1'b0;
      commit_seen_r <= 1'b0;
      link_wait_r <= 1'b0;
      link_ok_r <= 1'b0;
      next_valid_r <= 1'b0;
      head_r <= H_IDLE;
      abandon_job_r <= 1'b0;
    end else begin
      head_r <= head_nxt;
      abandon_job_r <= abandon_job_nxt;
      next_valid_r <= next_valid_nxt;
      state_r <= state_nxt;
      link_wait_r <= link_wait_nxt;
      link_ok_r <= link_ok_nxt;
      if (state_nxt == S_IDLE || abandon_job_nxt || pend_start) begin
        aborting_r <= 1'b0;
      end else if (i_abort && !abandon_job_r) begin
        aborting_r <= 1'b1;
      end
      if (head_r == H_PEEK && i_sp_req_ready) begin
        commit_seen_r <= 1'b0;
      end else if (i_commit) begin
        commit_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    qid_r <= qid_nxt;
    unstaged_r <= unstaged_nxt;
    pair_r <= pair_nxt;
    half_r <= half_nxt;
    link_r <= link_nxt;
    info_r <= info_nxt;
    ring_r <= ring_nxt;
    ring_n_r <= ring_n_nxt;
    broken_r <= broken_nxt;
    t_popped_r <= t_popped_nxt;
    pkts_popped_r <= pkts_popped_nxt;
    handed_r <= handed_nxt;
    buffer_r <= buffer_nxt;
    issued_r <= issued_nxt;
    landed_r <= landed_nxt;
    entry_r <= entry_nxt;
    desc_r <= desc_nxt;
    next_desc_r <= next_desc_nxt;
    lost_r <= lost_nxt;
    if (state_r == S_LOAD_WAIT && i_load_valid) begin
      ab_pkts_r <= i_load_entry.pkts;
    end
  end

`ifndef SYNTHESIS
  a_spr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_spr_valid && !i_spr_ready) |=> o_spr_valid && $stable(
      o_spr_cell
  ));
  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spd_valid |-> !tag_empty)
  else $error("sht_spill_turn: spill data with no read outstanding");
  a_eop_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spd_valid |-> (i_spd_meta.eop == tag_head.eop))
  else $error("sht_spill_turn: cell count and end of packet disagree");
  a_pop_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_sp_resp_valid && i_sp_resp.pop) |-> !i_sp_resp.empty)
  else $error("sht_spill_turn: pop of an empty T");
`endif

endmodule
