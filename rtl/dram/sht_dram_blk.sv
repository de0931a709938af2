module sht_dram_blk
  import sht_pkg::*;
#(
    parameter int unsigned CACHE_ENTRIES = 1024
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  glb_cfg_t                   i_glb_cfg,
    input  logic                       i_commit,
    input  logic                       i_init_done,
    input  logic                       i_alloc_req,
    output logic                       o_alloc_done,
    output logic                       o_alloc_ok,
    output dram_blk_t                  o_alloc_blk,
    input  logic                       i_free_sp_valid,
    output logic                       o_free_sp_ready,
    input  dram_blk_t                  i_free_sp_blk,
    input  logic                       i_free_rf_valid,
    output logic                       o_free_rf_ready,
    input  dram_blk_t                  i_free_rf_blk,
    output logic                       o_room,
    output logic                       o_aw_valid,
    input  logic                       i_aw_ready,
    output logic      [AXI_ADDR_W-1:0] o_aw_addr,
    output logic                       o_w_valid,
    input  logic                       i_w_ready,
    output logic      [AXI_DATA_W-1:0] o_w_data,
    output logic                       o_w_last,
    input  logic                       i_b_valid,
    input  logic      [           1:0] i_b_resp,
    output logic                       o_ar_valid,
    input  logic                       i_ar_ready,
    output logic      [AXI_ADDR_W-1:0] o_ar_addr,
    input  logic                       i_r_valid,
    input  logic      [AXI_DATA_W-1:0] i_r_data,
    input  logic      [           1:0] i_r_resp,
    input  logic                       i_r_last,
    output logic                       o_pool_empty,
    output logic                       o_bresp_err,
    output logic                       o_rresp_err,
    output logic      [           7:0] o_lost_blocks,
    output logic      [  DRAM_BLK_W:0] o_free_blocks
);

  localparam int unsigned COUNT_W = DRAM_BLK_W + 1;
  localparam int unsigned RING_GROUP_W = COUNT_W - 8;
  localparam int unsigned SLOT_W = RING_GROUP_W + 2;
  localparam int unsigned ENTRY_BITS = 32;
  localparam int unsigned ROW_ENTRIES = AXI_DATA_W / ENTRY_BITS;
  localparam int unsigned CACHE_ROW_W = ROW_ENTRIES * DRAM_BLK_W;
  localparam int unsigned CACHE_ROWS = CACHE_ENTRIES / ROW_ENTRIES;
  localparam int unsigned ROW_PTR_W = $clog2(CACHE_ROWS);
  localparam int unsigned COL_W = $clog2(ROW_ENTRIES);
  localparam int unsigned ENTRY_PTR_W = ROW_PTR_W + COL_W;
  localparam int unsigned HEAD_CNT_W = $clog2(CACHE_ENTRIES + 1);
  localparam int unsigned ROWS_CNT_W = $clog2(CACHE_ROWS + 1);
  localparam int unsigned BURST_ROWS = DRAM_BURST_BEATS;
  localparam int unsigned BURST_ENTRIES = BURST_ROWS * ROW_ENTRIES;
  localparam int unsigned BURST_BYTES = DRAM_BURST_BEATS * AXI_DATA_W / 8;
  localparam int unsigned STAGE_ENTRIES = ROW_ENTRIES - 1;
  localparam int unsigned SETUP_LAST = 5;
  localparam logic [HEAD_CNT_W-1:0] HEAD_READ_LIMIT = HEAD_CNT_W'(CACHE_ENTRIES - BURST_ENTRIES);

  typedef logic [ROW_ENTRIES-1:0][DRAM_BLK_W-1:0] row_t;
  typedef logic [COUNT_W-1:0] count_t;

  // steps of the free count, indexed by {free, allocation, ring write lost, ring read lost}
  function automatic logic [15:0][COUNT_W-1:0] free_steps();
    logic [15:0][COUNT_W-1:0] steps;
    for (int e = 0; e < 16; e++) begin
      steps[e] = COUNT_W'(int'(e[3]) - int'(e[2]) - int'(BURST_ENTRIES) * (int'(e[1]) + int'(e[0])));
    end
    return steps;
  endfunction

  localparam logic [15:0][COUNT_W-1:0] FREE_STEPS = free_steps();

  typedef enum logic [1:0] {
    A_IDLE    = 2'd0,
    A_DECIDE  = 2'd1,
    A_UNSTAGE = 2'd2,
    A_LOAD    = 2'd3
  } alloc_state_e;

  function automatic row_t row_of_beat(logic [AXI_DATA_W-1:0] beat);
    row_t row;
    for (int i = 0; i < int'(ROW_ENTRIES); i++) begin
      row[i] = beat[i*ENTRY_BITS+:DRAM_BLK_W];
    end
    return row;
  endfunction

  // region setup
  logic [2:0] setup_step_r;
  logic setup_busy;
  logic region_change;
  logic [AXI_ADDR_W-1:0] cfg_base_r;
  logic [COUNT_W-1:0] cfg_blocks_r;
  logic [RING_GROUP_W-1:0] groups_r;
  logic [COUNT_W-1:0] data_blocks_r;
  logic [SLOT_W-1:0] ring_slots_r;
  logic [AXI_ADDR_W-1:0] ring_base_r;
  logic [COUNT_W:0] blocks_round;

  // never-used counter
  logic [COUNT_W-1:0] fresh_r;
  logic [COUNT_W-1:0] fresh_nxt;
  logic [COUNT_W-1:0] fresh_left_r;
  logic [COUNT_W-1:0] fresh_left_nxt;

  // head cache
  logic [ENTRY_PTR_W-1:0] head_rd_r;
  logic [ENTRY_PTR_W-1:0] head_rd_nxt;
  logic [ROW_PTR_W-1:0] head_wr_row_r;
  logic [ROW_PTR_W-1:0] head_wr_row_nxt;
  logic [HEAD_CNT_W-1:0] head_count_r;
  logic [HEAD_CNT_W-1:0] head_count_nxt;
  logic head_re;
  logic head_we;
  logic [ROW_PTR_W-1:0] head_waddr;
  row_t head_rdata;

  // ring
  logic [SLOT_W-1:0] ring_count_r;
  logic [SLOT_W-1:0] ring_count_nxt;
  logic [SLOT_W-1:0] ring_rd_slot_r;
  logic [SLOT_W-1:0] ring_rd_slot_nxt;
  logic [SLOT_W-1:0] ring_wr_slot_r;
  logic [SLOT_W-1:0] ring_wr_slot_nxt;
  logic [AXI_ADDR_W-1:0] ring_rd_addr_r;
  logic [AXI_ADDR_W-1:0] ring_rd_addr_nxt;
  logic [AXI_ADDR_W-1:0] ring_wr_addr_r;
  logic [AXI_ADDR_W-1:0] ring_wr_addr_nxt;

  // tail cache: a staging row in flops ahead of the RAM rows
  dram_blk_t [STAGE_ENTRIES-1:0] stage_r;
  dram_blk_t [STAGE_ENTRIES-1:0] stage_nxt;
  logic [COL_W-1:0] stage_count_r;
  logic [COL_W-1:0] stage_count_nxt;
  row_t stage_padded;
  dram_blk_t stage_top;
  logic [ROW_PTR_W-1:0] tail_rd_row_r;
  logic [ROW_PTR_W-1:0] tail_rd_row_nxt;
  logic [ROW_PTR_W-1:0] tail_wr_row_r;
  logic [ROW_PTR_W-1:0] tail_wr_row_nxt;
  logic [ROWS_CNT_W-1:0] tail_rows_r;
  logic [ROWS_CNT_W-1:0] tail_rows_nxt;
  logic tail_we;
  logic [ROW_PTR_W-1:0] tail_waddr;
  row_t tail_wdata;
  logic tail_re;
  logic [ROW_PTR_W-1:0] tail_raddr;
  row_t tail_rdata;

  // frees
  logic free_room;
  logic free_turn_sp_r;
  logic free_sp_take;
  logic free_rf_take;
  logic free_push;
  dram_blk_t free_blk;

  // allocation
  alloc_state_e alloc_state_r;
  alloc_state_e alloc_state_nxt;
  logic alloc_done_nxt;
  logic alloc_ok_nxt;
  dram_blk_t alloc_blk_nxt;
  logic alloc_done_r;
  logic alloc_ok_r;
  dram_blk_t alloc_blk_r;
  logic alloc_head_r;
  logic alloc_head_nxt;
  logic [COL_W-1:0] alloc_col_r;
  logic take_fresh;
  logic take_head;
  logic take_stage;
  logic unstage_read;
  logic load_stage;

  // ring bursts
  logic wr_want;
  logic wr_live;
  logic wr_done;
  logic wr_ok;
  logic wr_lost;
  logic w_read;
  logic [ROW_PTR_W-1:0] w_raddr;
  logic [SLOT_W-1:0] ring_used;
  logic rd_want;
  logic rd_start;
  logic rd_live;
  logic rd_ok;
  logic rd_lost;

  // blocks that can be handed out
  count_t free_blocks_r;
  count_t free_blocks_nxt;
  count_t free_step;

  // status
  logic [1:0] lost_pending_r;
  logic pool_empty_r;
  logic room_r;
  logic room_big;
  logic [2:0] room_small;

  // only the region fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  glb_cfg_t glb_cfg_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign glb_cfg_unused = i_glb_cfg;

  // region setup, also after reset
  assign setup_busy = setup_step_r != '0;
  assign region_change = i_commit && (setup_busy || i_glb_cfg.dram_base != cfg_base_r ||
      i_glb_cfg.dram_blocks != cfg_blocks_r);
  assign blocks_round = {1'b0, cfg_blocks_r} + (COUNT_W + 1)'(511);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_step_r <= 3'd1;
    end else if (region_change) begin
      setup_step_r <= 3'd1;
    end else if (setup_step_r == 3'(SETUP_LAST)) begin
      setup_step_r <= '0;
    end else if (setup_busy) begin
      setup_step_r <= setup_step_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    case (setup_step_r)
      3'd1: begin
        cfg_base_r   <= i_glb_cfg.dram_base;
        cfg_blocks_r <= i_glb_cfg.dram_blocks;
      end
      3'd2: groups_r <= RING_GROUP_W'(blocks_round >> 9);
      3'd3: begin
        data_blocks_r <= cfg_blocks_r - COUNT_W'(groups_r);
        ring_slots_r  <= {groups_r, 2'b00};
      end
      3'd4: ring_base_r <= cfg_base_r + (AXI_ADDR_W'(data_blocks_r) << 11);
      default: ;
    endcase
  end

  // free ports take turns
  assign free_room = !setup_busy && (tail_rows_r != ROWS_CNT_W'(CACHE_ROWS)) &&
      (alloc_state_r != A_UNSTAGE) && (alloc_state_r != A_LOAD);
  assign o_free_sp_ready = free_room && (free_turn_sp_r || !i_free_rf_valid);
  assign o_free_rf_ready = free_room && (!free_turn_sp_r || !i_free_sp_valid);
  assign free_sp_take = i_free_sp_valid && o_free_sp_ready;
  assign free_rf_take = i_free_rf_valid && o_free_rf_ready;
  assign free_push = free_sp_take || free_rf_take;
  assign free_blk = free_sp_take ? i_free_sp_blk : i_free_rf_blk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_turn_sp_r <= 1'b0;
    end else if (free_sp_take) begin
      free_turn_sp_r <= 1'b0;
    end else if (free_rf_take) begin
      free_turn_sp_r <= 1'b1;
    end
  end

  // padded to a full row so the index never leaves the array
  assign stage_padded = {DRAM_BLK_W'(0), stage_r};
  assign stage_top = stage_padded[stage_count_r-1'b1];

  // allocation sources in order: counter, head cache, ring, tail cache
  always_comb begin
    alloc_state_nxt = alloc_state_r;
    alloc_done_nxt = 1'b0;
    alloc_ok_nxt = 1'b0;
    alloc_blk_nxt = alloc_blk_r;
    alloc_head_nxt = 1'b0;
    take_fresh = 1'b0;
    take_head = 1'b0;
    take_stage = 1'b0;
    unstage_read = 1'b0;
    load_stage = 1'b0;
    case (alloc_state_r)
      A_IDLE: begin
        if (i_alloc_req) begin
          alloc_state_nxt = A_DECIDE;
        end
      end
      A_DECIDE: begin
        if (setup_busy) begin
          alloc_state_nxt = A_DECIDE;
        end else if (fresh_left_r != '0) begin
          take_fresh = 1'b1;
          alloc_blk_nxt = DRAM_BLK_W'(fresh_r);
        end else if (head_count_r != '0) begin
          take_head = 1'b1;
          alloc_head_nxt = 1'b1;
        end else if (rd_live || ring_count_r != '0) begin
          // indices of a ring burst in flight are counted in the pool, so wait for them
          alloc_state_nxt = A_DECIDE;
        end else if (stage_count_r != '0) begin
          take_stage = 1'b1;
          alloc_blk_nxt = stage_top;
        end else if (tail_rows_r > (wr_live ? ROWS_CNT_W'(BURST_ROWS) : '0)) begin
          alloc_state_nxt = A_UNSTAGE;
        end else if (wr_live) begin
          alloc_state_nxt = A_DECIDE;
        end else begin
          alloc_done_nxt  = 1'b1;
          alloc_state_nxt = A_IDLE;
        end
        if (take_fresh || take_head || take_stage) begin
          alloc_done_nxt = 1'b1;
          alloc_ok_nxt = 1'b1;
          alloc_state_nxt = A_IDLE;
        end
      end
      A_UNSTAGE: begin
        // a free may have reached the staging row since the decision
        alloc_state_nxt = A_DECIDE;
        if (!setup_busy && stage_count_r == '0 &&
            tail_rows_r > (wr_live ? ROWS_CNT_W'(BURST_ROWS) : '0)) begin
          unstage_read = 1'b1;
          alloc_state_nxt = A_LOAD;
        end
      end
      default: begin
        if (setup_busy) begin
          alloc_state_nxt = A_DECIDE;
        end else begin
          load_stage = 1'b1;
          alloc_done_nxt = 1'b1;
          alloc_ok_nxt = 1'b1;
          alloc_blk_nxt = tail_rdata[ROW_ENTRIES-1];
          alloc_state_nxt = A_IDLE;
        end
      end
    endcase
    if (region_change && alloc_state_nxt != A_IDLE) begin
      alloc_state_nxt = A_DECIDE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_state_r <= A_IDLE;
      alloc_done_r  <= 1'b0;
      alloc_ok_r    <= 1'b0;
      alloc_head_r  <= 1'b0;
      pool_empty_r  <= 1'b0;
    end else begin
      alloc_state_r <= alloc_state_nxt;
      alloc_done_r  <= alloc_done_nxt;
      alloc_ok_r    <= alloc_ok_nxt;
      alloc_head_r  <= alloc_head_nxt;
      pool_empty_r  <= alloc_done_nxt && !alloc_ok_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_blk_r <= alloc_blk_nxt;
    if (take_head) begin
      alloc_col_r <= head_rd_r[COL_W-1:0];
    end
  end

  assign o_alloc_done = alloc_done_r;
  assign o_alloc_ok = alloc_ok_r;
  assign o_alloc_blk = alloc_head_r ? head_rdata[alloc_col_r] : alloc_blk_r;
  assign o_pool_empty = pool_empty_r;

  // ring bursts; the slot of a read still in flight counts as used, so a write never
  // overtakes the read of the same address
  assign ring_used = ring_count_r + SLOT_W'(rd_live);
  assign wr_want = !setup_busy && i_init_done && (tail_rows_r >= ROWS_CNT_W'(BURST_ROWS)) &&
      (ring_used < ring_slots_r) && (alloc_state_r != A_UNSTAGE);
  assign rd_want = !setup_busy && i_init_done && (ring_count_r != '0) &&
      (head_count_r <= HEAD_READ_LIMIT);

  sht_dram_blk_ring #(
      .ROW_PTR_W(ROW_PTR_W)
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_void         (setup_busy || region_change),
      .i_region_change(region_change),
      .i_wr_want      (wr_want),
      .i_wr_addr      (ring_wr_addr_r),
      .i_wr_row       (tail_rd_row_r),
      .i_wr_hold      (unstage_read),
      .o_wr_live      (wr_live),
      .o_wr_done      (wr_done),
      .o_wr_ok        (wr_ok),
      .o_wr_lost      (wr_lost),
      .o_tail_re      (w_read),
      .o_tail_raddr   (w_raddr),
      .i_tail_rdata   (tail_rdata),
      .i_rd_want      (rd_want),
      .i_rd_addr      (ring_rd_addr_r),
      .i_rd_row       (head_wr_row_r),
      .o_rd_start     (rd_start),
      .o_rd_live      (rd_live),
      .o_rd_ok        (rd_ok),
      .o_rd_lost      (rd_lost),
      .o_head_we      (head_we),
      .o_head_waddr   (head_waddr),
      .o_aw_valid     (o_aw_valid),
      .i_aw_ready     (i_aw_ready),
      .o_aw_addr      (o_aw_addr),
      .o_w_valid      (o_w_valid),
      .i_w_ready      (i_w_ready),
      .o_w_data       (o_w_data),
      .o_w_last       (o_w_last),
      .i_b_valid      (i_b_valid),
      .i_b_resp       (i_b_resp),
      .o_ar_valid     (o_ar_valid),
      .i_ar_ready     (i_ar_ready),
      .o_ar_addr      (o_ar_addr),
      .i_r_valid      (i_r_valid),
      .i_r_resp       (i_r_resp),
      .i_r_last       (i_r_last),
      .o_bresp_err    (o_bresp_err),
      .o_rresp_err    (o_rresp_err)
  );

  // head cache RAM: ring beats in, one row per beat
  assign head_re = take_head;

  sht_ram_1r1w #(
      .DEPTH(CACHE_ROWS),
      .WIDTH(CACHE_ROW_W)
  ) u_head_ram (
      .i_clk  (i_clk),
      .i_re   (head_re),
      .i_raddr(head_rd_r[ENTRY_PTR_W-1:COL_W]),
      .o_rdata(head_rdata),
      .i_we   (head_we),
      .i_waddr(head_waddr),
      .i_wdata(row_of_beat(i_r_data))
  );

  // tail cache RAM: full staging rows in, ring beats and unstaged rows out
  assign tail_re = unstage_read || w_read;
  assign tail_raddr = unstage_read ? tail_wr_row_r - 1'b1 : w_raddr;

  sht_ram_1r1w #(
      .DEPTH(CACHE_ROWS),
      .WIDTH(CACHE_ROW_W)
  ) u_tail_ram (
      .i_clk  (i_clk),
      .i_re   (tail_re),
      .i_raddr(tail_raddr),
      .o_rdata(tail_rdata),
      .i_we   (tail_we),
      .i_waddr(tail_waddr),
      .i_wdata(tail_wdata)
  );

  // pool state
  always_comb begin
    fresh_nxt = fresh_r;
    fresh_left_nxt = fresh_left_r;
    head_rd_nxt = head_rd_r;
    head_wr_row_nxt = head_wr_row_r;
    head_count_nxt = head_count_r;
    ring_count_nxt = ring_count_r;
    ring_rd_slot_nxt = ring_rd_slot_r;
    ring_wr_slot_nxt = ring_wr_slot_r;
    ring_rd_addr_nxt = ring_rd_addr_r;
    ring_wr_addr_nxt = ring_wr_addr_r;
    stage_nxt = stage_r;
    stage_count_nxt = stage_count_r;
    tail_rd_row_nxt = tail_rd_row_r;
    tail_wr_row_nxt = tail_wr_row_r;
    tail_rows_nxt = tail_rows_r;
    tail_we = 1'b0;
    tail_waddr = tail_wr_row_r;
    tail_wdata = {free_blk, stage_r};

    if (take_fresh) begin
      fresh_nxt = fresh_r + 1'b1;
      fresh_left_nxt = fresh_left_r - 1'b1;
    end

    if (take_head) begin
      head_rd_nxt = head_rd_r + 1'b1;
      head_count_nxt = head_count_nxt - 1'b1;
    end
    if (rd_ok) begin
      head_wr_row_nxt = head_wr_row_r + ROW_PTR_W'(BURST_ROWS);
      head_count_nxt  = head_count_nxt + HEAD_CNT_W'(BURST_ENTRIES);
    end

    // the ring head moves at issue, the tail only on OKAY
    if (rd_start) begin
      ring_count_nxt = ring_count_nxt - 1'b1;
      if (ring_rd_slot_r == ring_slots_r - 1'b1) begin
        ring_rd_slot_nxt = '0;
        ring_rd_addr_nxt = ring_base_r;
      end else begin
        ring_rd_slot_nxt = ring_rd_slot_r + 1'b1;
        ring_rd_addr_nxt = ring_rd_addr_r + AXI_ADDR_W'(BURST_BYTES);
      end
    end
    if (wr_done) begin
      tail_rd_row_nxt = tail_rd_row_r + ROW_PTR_W'(BURST_ROWS);
      tail_rows_nxt   = tail_rows_nxt - ROWS_CNT_W'(BURST_ROWS);
      if (wr_ok) begin
        ring_count_nxt = ring_count_nxt + 1'b1;
        if (ring_wr_slot_r == ring_slots_r - 1'b1) begin
          ring_wr_slot_nxt = '0;
          ring_wr_addr_nxt = ring_base_r;
        end else begin
          ring_wr_slot_nxt = ring_wr_slot_r + 1'b1;
          ring_wr_addr_nxt = ring_wr_addr_r + AXI_ADDR_W'(BURST_BYTES);
        end
      end
    end

    // staging row: a pop and a push in one cycle share the top entry
    if (take_stage && free_push) begin
      stage_nxt[stage_count_r-1'b1] = free_blk;
    end else if (take_stage) begin
      stage_count_nxt = stage_count_r - 1'b1;
    end else if (free_push && stage_count_r == COL_W'(STAGE_ENTRIES)) begin
      tail_we = 1'b1;
      tail_wr_row_nxt = tail_wr_row_r + 1'b1;
      tail_rows_nxt = tail_rows_nxt + 1'b1;
      stage_count_nxt = '0;
    end else if (free_push) begin
      stage_nxt[stage_count_r] = free_blk;
      stage_count_nxt = stage_count_r + 1'b1;
    end
    if (unstage_read) begin
      tail_wr_row_nxt = tail_wr_row_r - 1'b1;
      tail_rows_nxt   = tail_rows_nxt - 1'b1;
    end
    if (load_stage) begin
      for (int i = 0; i < int'(STAGE_ENTRIES); i++) begin
        stage_nxt[i] = tail_rdata[i];
      end
      stage_count_nxt = COL_W'(STAGE_ENTRIES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || setup_busy) begin
      fresh_r <= '0;
      fresh_left_r <= (setup_step_r == 3'(SETUP_LAST)) ? data_blocks_r : '0;
      head_rd_r <= '0;
      head_wr_row_r <= '0;
      head_count_r <= '0;
      ring_count_r <= '0;
      ring_rd_slot_r <= '0;
      ring_wr_slot_r <= '0;
      ring_rd_addr_r <= ring_base_r;
      ring_wr_addr_r <= ring_base_r;
      stage_count_r <= '0;
      tail_rd_row_r <= '0;
      tail_wr_row_r <= '0;
      tail_rows_r <= '0;
    end else begin
      fresh_r <= fresh_nxt;
      fresh_left_r <= fresh_left_nxt;
      head_rd_r <= head_rd_nxt;
      head_wr_row_r <= head_wr_row_nxt;
      head_count_r <= head_count_nxt;
      ring_count_r <= ring_count_nxt;
      ring_rd_slot_r <= ring_rd_slot_nxt;
      ring_wr_slot_r <= ring_wr_slot_nxt;
      ring_rd_addr_r <= ring_rd_addr_nxt;
      ring_wr_addr_r <= ring_wr_addr_nxt;
      stage_count_r <= stage_count_nxt;
      tail_rd_row_r <= tail_rd_row_nxt;
      tail_wr_row_r <= tail_wr_row_nxt;
      tail_rows_r <= tail_rows_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r <= stage_nxt;
  end

  // room for a new segment, and error reporting
  assign room_big = (fresh_left_r >= COUNT_W'(BLK_AHEAD)) ||
      (head_count_r >= HEAD_CNT_W'(BLK_AHEAD)) || (ring_count_r != '0) || rd_live ||
      (tail_rows_r != '0) || (stage_count_r >= COL_W'(BLK_AHEAD));
  assign room_small = 3'(fresh_left_r[1:0]) + 3'(head_count_r[1:0]) + 3'(stage_count_r[1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
      lost_pending_r <= '0;
    end else begin
      room_r <= !setup_busy && (room_big || room_small >= 3'(BLK_AHEAD));
      lost_pending_r <= lost_pending_r + 2'(wr_lost) + 2'(rd_lost) - 2'(lost_pending_r != '0);
    end
  end

  assign o_room = room_r;

  // free count, one step a cycle from a constant table
  assign free_step = FREE_STEPS[{free_push, alloc_ok_nxt, wr_lost, rd_lost}];
  assign free_blocks_nxt = free_blocks_r + free_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || setup_busy) begin
      free_blocks_r <= (setup_step_r == 3'(SETUP_LAST)) ? data_blocks_r : '0;
    end else begin
      free_blocks_r <= free_blocks_nxt;
    end
  end

  assign o_free_blocks = free_blocks_r;
  assign o_lost_blocks = (lost_pending_r != '0) ? 8'(BURST_ENTRIES) : 8'd0;

`ifndef SYNTHESIS
  if ((CACHE_ROWS != (1 << ROW_PTR_W)) || (CACHE_ROWS < 2 * BURST_ROWS)) begin : g_size_check
    $error("sht_dram_blk: CACHE_ENTRIES must be a power of two and hold two bursts");
  end

  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_req |-> alloc_state_r == A_IDLE)
  else $error("sht_dram_blk: allocation request while one is outstanding");
  a_alloc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_done && o_alloc_ok && !setup_busy |-> COUNT_W'(o_alloc_blk) < data_blocks_r)
  else $error("sht_dram_blk: block %0d outside the data area", o_alloc_blk);
  a_head_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_count_r <= HEAD_CNT_W'(CACHE_ENTRIES));
  a_tail_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_rows_r <= ROWS_CNT_W'(CACHE_ROWS));
  a_ring_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || setup_busy)
      ring_count_r <= ring_slots_r);
  a_idle_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done |-> !o_aw_valid && !o_ar_valid && !o_w_valid);
  a_stage_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_stage |-> stage_count_r != '0);
  a_free_blocks_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || setup_busy)
      free_blocks_r <= data_blocks_r)
  else $error("sht_dram_blk: %0d free blocks in a region of %0d", free_blocks_r, data_blocks_r);
  a_lost_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_pending_r != 2'd3);
`endif

endmodule
