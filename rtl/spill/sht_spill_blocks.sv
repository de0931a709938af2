module sht_spill_blocks
  import sht_pkg::*;
  import sht_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // queues that entered spilling and wait for their first blocks
    input  logic [NUM_QUEUES-1:0] i_start_want,
    output logic                  o_start_take,
    output qid_t                  o_start_take_qid,

    // segment state of a started queue
    output logic                        o_seg_valid,
    input  logic                        i_seg_ready,
    output qid_t                        o_seg_qid,
    output dram_blk_t  [RING_SLOTS-1:0] o_seg_ring,
    output logic       [    RING_W-1:0] o_seg_ring_n,
    output logic                        o_seg_ok,
    output logic                        o_seg_start_valid,
    output seg_start_t                  o_seg_start,

    // allocations of the turn engine, which come first
    input  logic i_turn_alloc_want,
    output logic o_alloc_busy,
    output logic o_turn_alloc_done,

    // block manager
    output logic      o_alloc_req,
    input  logic      i_alloc_done,
    input  logic      i_alloc_ok,
    input  dram_blk_t i_alloc_blk,
    output logic      o_free_valid,
    input  logic      i_free_ready,
    output dram_blk_t o_free_blk,

    // blocks ahead of a spliced segment, never held off
    input  logic                       i_splice_free_valid,
    input  dram_blk_t [RING_SLOTS-1:0] i_splice_ring,
    input  logic      [    RING_W-1:0] i_splice_ring_n,
    output logic                       o_splice_busy,

    // blocks of an abandoned segment
    input  logic                       i_turn_free_valid,
    output logic                       o_turn_free_ready,
    input  dram_blk_t [RING_SLOTS-1:0] i_turn_free_ring,
    input  logic      [    RING_W-1:0] i_turn_free_ring_n
);

  // segment start
  typedef enum logic [1:0] {
    G_IDLE,
    G_ALLOC,
    G_FREE,
    G_INIT
  } start_state_e;

  start_state_e start_state_r;
  qid_t start_qid_r;
  logic [1:0] start_count_r;
  logic start_ok_r;
  dram_blk_t [BLK_AHEAD-1:0] start_blk_r;
  logic start_pick_valid;
  qid_t start_pick_qid;
  logic start_take;
  logic start_free_valid;
  logic start_free_ready;
  logic start_alloc_want;

  // allocation, one outstanding
  logic alloc_busy_r;
  logic alloc_turn_r;
  logic alloc_issue;

  assign alloc_issue = !alloc_busy_r && (i_turn_alloc_want || start_alloc_want);
  assign o_alloc_req = alloc_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_busy_r <= 1'b0;
      alloc_turn_r <= 1'b0;
    end else if (alloc_issue) begin
      alloc_busy_r <= 1'b1;
      alloc_turn_r <= i_turn_alloc_want;
    end else if (i_alloc_done) begin
      alloc_busy_r <= 1'b0;
    end
  end

  // segment start: four blocks, then refill learns them
  sht_spill_pick u_start_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_want(i_start_want),
      .i_enable(1'b1),
      .o_valid(start_pick_valid),
      .o_qid(start_pick_qid),
      .o_kind(),
      .i_take(start_take)
  );

  assign start_take = (start_state_r == G_IDLE) && start_pick_valid && i_init_done;
  assign start_alloc_want = (start_state_r == G_ALLOC) && !i_turn_alloc_want;
  assign o_seg_valid = start_state_r == G_INIT;
  assign start_free_valid = start_state_r == G_FREE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_state_r <= G_IDLE;
    end else begin
      case (start_state_r)
        G_IDLE: begin
          if (start_take) begin
            start_state_r <= G_ALLOC;
          end
        end
        G_ALLOC: begin
          if (i_alloc_done && !alloc_turn_r) begin
            if (!i_alloc_ok) begin
              start_state_r <= (start_count_r != '0) ? G_FREE : G_INIT;
            end else if (start_count_r == 2'(BLK_AHEAD - 1)) begin
              start_state_r <= G_INIT;
            end
          end
        end
        G_FREE: begin
          if (start_free_ready) begin
            start_state_r <= G_INIT;
          end
        end
        G_INIT: begin
          if (i_seg_ready) begin
            start_state_r <= G_IDLE;
          end
        end
        default: start_state_r <= G_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_take) begin
      start_qid_r   <= start_pick_qid;
      start_count_r <= '0;
      start_ok_r    <= 1'b1;
    end
    if ((start_state_r == G_ALLOC) && i_alloc_done && !alloc_turn_r) begin
      if (i_alloc_ok) begin
        start_blk_r[start_count_r] <= i_alloc_blk;
        start_count_r <= start_count_r + 1'b1;
      end else begin
        start_ok_r <= 1'b0;
      end
    end
  end

  dram_blk_t [RING_SLOTS-1:0] start_ring;

  always_comb begin
    start_ring = '0;
    for (int i = 0; i < BLK_AHEAD; i++) begin
      start_ring[i] = start_blk_r[i];
    end
  end

  assign o_seg_start_valid = (start_state_r == G_INIT) && i_seg_ready && start_ok_r;
  assign o_seg_start = '{qid: start_qid_r, blocks: start_blk_r};

  // block returns: blocks ahead of a spliced segment, of an abandoned one, of a failed start
  dram_blk_t [RING_SLOTS-1:0] rel_splice_ring_r;
  logic [RING_W-1:0] rel_splice_n_r;
  logic [RING_W-1:0] rel_splice_idx_r;
  dram_blk_t [RING_SLOTS-1:0] rel_job_ring_r;
  logic [RING_W-1:0] rel_job_n_r;
  logic [RING_W-1:0] rel_job_idx_r;
  logic rel_job_busy;
  logic rel_from_splice;

  assign o_splice_busy = rel_splice_idx_r != rel_splice_n_r;
  assign rel_job_busy  = rel_job_idx_r != rel_job_n_r;
  // a block offered and not yet taken stays on the port
  logic rel_hold_r;
  logic rel_from_splice_r;

  assign rel_from_splice = rel_hold_r ? rel_from_splice_r : o_splice_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_hold_r <= 1'b0;
      rel_from_splice_r <= 1'b0;
    end else begin
      rel_hold_r <= o_free_valid && !i_free_ready;
      rel_from_splice_r <= rel_from_splice;
    end
  end
  assign o_free_valid = o_splice_busy || rel_job_busy;
  logic [RING_W-1:0] rel_idx;
  dram_blk_t [RING_SLOTS-1:0] rel_ring;

  assign rel_idx = rel_from_splice ? rel_splice_idx_r : rel_job_idx_r;
  assign rel_ring = rel_from_splice ? rel_splice_ring_r : rel_job_ring_r;
  assign o_free_blk = (rel_idx < RING_W'(RING_SLOTS)) ? rel_ring[rel_idx] : '0;
  assign o_turn_free_ready = !rel_job_busy;
  assign start_free_ready = !rel_job_busy && !i_turn_free_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_splice_n_r <= '0;
      rel_splice_idx_r <= '0;
      rel_job_n_r <= '0;
      rel_job_idx_r <= '0;
    end else begin
      if (i_splice_free_valid) begin
        rel_splice_n_r   <= i_splice_ring_n;
        rel_splice_idx_r <= '0;
      end else if (i_free_ready && rel_from_splice && o_splice_busy) begin
        rel_splice_idx_r <= rel_splice_idx_r + 1'b1;
      end
      if (i_turn_free_valid && o_turn_free_ready) begin
        rel_job_n_r   <= i_turn_free_ring_n;
        rel_job_idx_r <= '0;
      end else if (start_free_valid && start_free_ready) begin
        rel_job_n_r   <= RING_W'(start_count_r);
        rel_job_idx_r <= '0;
      end else if (i_free_ready && !rel_from_splice && rel_job_busy) begin
        rel_job_idx_r <= rel_job_idx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_splice_free_valid) begin
      rel_splice_ring_r <= i_splice_ring;
    end
    if (i_turn_free_valid && o_turn_free_ready) begin
      rel_job_ring_r <= i_turn_free_ring;
    end else if (start_free_valid && start_free_ready) begin
      rel_job_ring_r <= start_ring;
    end
  end

  assign o_start_take = start_take;
  assign o_start_take_qid = start_pick_qid;
  assign o_seg_qid = start_qid_r;
  assign o_seg_ring = start_ring;
  assign o_seg_ring_n = start_ok_r ? RING_W'(BLK_AHEAD) : '0;
  assign o_seg_ok = start_ok_r;
  assign o_alloc_busy = alloc_busy_r;
  assign o_turn_alloc_done = i_alloc_done && alloc_turn_r;

`ifndef SYNTHESIS
  a_splice_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_splice_free_valid |-> !o_splice_busy)
  else $error("sht_spill_blocks: blocks of two spliced segments pending");
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_free_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_free_valid && !i_free_ready) |=> o_free_valid && $stable(
      o_free_blk
  ));
  a_alloc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_req |-> !alloc_busy_r);
`endif

endmodule
