module sht_cellbuf
  import sht_pkg::BEAT_DATA_W, sht_pkg::CELL_DATA_W, sht_pkg::LAST_BYTES_W;
  import sht_pkg::bank_t, sht_pkg::row_t, sht_pkg::cell_id_t, sht_pkg::pair_t;
  import sht_pkg::refcnt_t, sht_pkg::cell_cnt_t;
  import sht_cellbuf_pkg::*;
#(
    parameter int unsigned NUM_BANKS = sht_pkg::NUM_BANKS,
    parameter int unsigned BANK_ROWS = sht_pkg::BANK_ROWS,
    localparam int unsigned RW = $clog2(BANK_ROWS),
    localparam int unsigned BW = $clog2(NUM_BANKS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // ingress write
    input  logic                          i_inw_valid,
    output logic                          o_inw_ready,
    input  logic       [ BEAT_DATA_W-1:0] i_inw_data,
    input  logic                          i_inw_two,
    input  logic                          i_inw_sop,
    input  logic                          i_inw_eop,
    input  refcnt_t                       i_inw_refcnt,
    input  logic       [LAST_BYTES_W-1:0] i_inw_last_bytes,
    output logic                          o_inw_pair_valid,
    output pair_t                         o_inw_pair,
    // dequeue read
    input  logic                          i_dqr_valid,
    output logic                          o_dqr_ready,
    input  pair_t                         i_dqr_pair,
    input  logic       [    DQ_TAG_W-1:0] i_dqr_tag,
    output logic                          o_dqd_valid,
    output logic       [ BEAT_DATA_W-1:0] o_dqd_data,
    output logic       [    DQ_TAG_W-1:0] o_dqd_tag,
    output logic                          o_dql_valid,
    output pair_t                         o_dql_next,
    // spill read
    input  logic                          i_spr_valid,
    output logic                          o_spr_ready,
    input  cell_id_t                      i_spr_cell,
    output logic                          o_spd_valid,
    output logic       [ CELL_DATA_W-1:0] o_spd_data,
    output cell_link_t                    o_spd_meta,
    // refill write
    input  logic                          i_rfw_valid,
    output logic                          o_rfw_ready,
    input  logic       [ CELL_DATA_W-1:0] i_rfw_data,
    // only the bank of the mate matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_id_t                      i_rfw_mate,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_rfw_mate_valid,
    output cell_id_t                      o_rfw_cell,
    // link write at refill commit
    input  logic                          i_lnk_valid,
    output logic                          o_lnk_ready,
    // the link word sits with the first cell of the pair
    /* verilator lint_off UNUSEDSIGNAL */
    input  pair_t                         i_lnk_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pair_t                         i_lnk_next,
    // free of a landed refill cell, returning the link it held (idle when left open)
    input  logic                          i_rff_valid = 1'b0,
    output logic                          o_rff_ready,
    input  cell_id_t                      i_rff_cell = '0,
    output logic                          o_rff_next_valid,
    output pair_t                         o_rff_next,
    // status
    output cell_cnt_t                     o_free_cells,
    output logic                          o_init_done
);

  // candidate banks, picked a cycle ahead
  logic [NUM_CANDS-1:0] cand_valid;
  bank_t cand_bank[NUM_CANDS];
  logic [NUM_BANKS-1:0] cand_onehot[NUM_CANDS];
  logic [NUM_CANDS-1:0] cand_head;
  logic one_bank_ok;
  logic one_bank_second;

  // free list
  logic [NUM_BANKS-1:0] has_rows;
  logic [NUM_BANKS-1:0] head_valid;
  logic [NUM_BANKS-1:0] second_valid;
  row_t head_row[NUM_BANKS];
  row_t second_row[NUM_BANKS];
  logic [NUM_BANKS-1:0] wb_next;
  logic [NUM_BANKS-1:0] eligible;
  logic [NUM_BANKS-1:0] excluded;

  // read register and read ports
  logic dqr_ready;
  logic dq_accept;
  logic dqr_valid_r;
  pair_t dqr_pair_r;
  logic [DQ_TAG_W-1:0] dqr_tag_r;
  logic dqr_one_bank_r;
  logic turn_r;
  logic single_wait_r;
  logic dq_fire;
  logic dq_one_bank;
  logic second_read_r;
  cell_id_t second_cell_r;
  logic [NUM_RD_PORTS-1:0] rd_valid;
  cell_id_t rd_cell[NUM_RD_PORTS];

  // spill queue
  logic [SPILL_QUEUE_DEPTH-1:0] spq_valid_r;
  logic [SPILL_QUEUE_DEPTH-1:0] spq_valid_nxt;
  logic spq_armed_r;
  logic spq_armed_nxt;
  cell_id_t spq_cell_r[SPILL_QUEUE_DEPTH];
  cell_id_t spq_cell_nxt[SPILL_QUEUE_DEPTH];
  logic spq_placed;
  logic spr_fire;
  logic sp_fire;

  // writes
  logic [NUM_CANDS-1:0] inw_slot0;
  logic [NUM_CANDS-1:0] inw_slot1;
  logic [NUM_CANDS-1:0] rfw_slot;
  logic inw_one_bank;
  logic inw_ready;
  logic rfw_ready;
  logic inw_fire;
  logic rfw_fire;
  logic [NUM_BANKS-1:0] sel_in0;
  logic [NUM_BANKS-1:0] sel_in1;
  logic [NUM_BANKS-1:0] sel_rfw;
  logic [NUM_BANKS-1:0] alloc;
  logic [NUM_BANKS-1:0] pop_two;
  logic [NUM_BANKS-1:0] count_set;
  row_t count_set_row[NUM_BANKS];
  cell_state_t count_set_state[NUM_BANKS];
  cell_state_t rd_state[NUM_RD_PORTS];
  logic [1:0] alloc_cells;
  cell_state_t inw_state_c0;
  cell_state_t inw_state_c1;
  cell_id_t pick_c0;
  cell_id_t pick_c1;
  cell_id_t pick_rfw;
  pair_t inw_pair_r;
  logic inw_fire_r;
  cell_id_t rfw_cell_r;

  // second cell of a pair left in one bank
  logic hold_valid_r;
  cell_id_t hold_cell_r;
  logic [CELL_DATA_W-1:0] hold_data_r;
  cell_state_t hold_state_r;

  // chain links
  logic link_wb_r;
  cell_id_t link_wb_cell_r;
  logic lnk_valid_r;
  cell_id_t lnk_cell_r;
  pair_t lnk_next_r;
  logic lnk_fire;
  logic lnk_accept;

  // refill frees
  logic rff_valid_r;
  cell_id_t rff_cell_r;
  logic rff_fire;
  logic rff_accept;
  logic rff_fire_r;
  bank_t rff_bank_r;
  logic [NUM_BANKS-1:0] push_busy;

  // bank memories
  logic [CELL_DATA_W-1:0] data_rdata[NUM_BANKS];
  pair_t link_rdata[NUM_BANKS];

  // read return
  logic dq_s1_valid_r;
  logic [DQ_TAG_W-1:0] dq_s1_tag_r;
  logic dq_s1_two_r;
  logic dq_s1_one_bank_r;
  bank_t dq_s1_bank0_r;
  bank_t dq_s1_bank1_r;
  logic sp_s1_valid_r;
  bank_t sp_s1_bank_r;
  logic spd_eop_r;
  logic [LAST_BYTES_W-1:0] spd_last_bytes_r;
  logic dqd_valid_r;
  logic [CELL_DATA_W-1:0] dqd_low_r;
  logic [CELL_DATA_W-1:0] dqd_high_r;
  logic dqd_high_late_r;
  bank_t dqd_high_bank_r;
  logic [DQ_TAG_W-1:0] dqd_tag_r;
  logic spd_valid_r;
  logic [CELL_DATA_W-1:0] spd_data_r;
  pair_t spd_next_r;
  logic init_done_r;

  // Readies are formed from registers only. They come up with init_done_r, so a transfer taken in
  // the first cycle of a reset is dropped by the reset of both sides.
  // A one-bank ingress pair is taken only in turn cycles, where no read is accepted, because its
  // second cell is written in the cycle the read would execute.
  assign dqr_ready   = init_done_r && !(dqr_valid_r && dqr_one_bank_r) && !(one_bank_ok && turn_r);
  assign o_dqr_ready = dqr_ready;
  assign dq_accept   = i_dqr_valid && dqr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dqr_valid_r <= 1'b0;
      turn_r <= 1'b0;
      single_wait_r <= 1'b0;
    end else begin
      dqr_valid_r <= dq_accept;
      turn_r <= !turn_r;
      single_wait_r <= i_inw_valid && !i_inw_two && !inw_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dq_accept) begin
      dqr_pair_r <= i_dqr_pair;
      dqr_tag_r <= i_dqr_tag;
      dqr_one_bank_r <= i_dqr_pair.two && (i_dqr_pair.c0.bank == i_dqr_pair.c1.bank);
    end
  end

  // the registered read executes now
  assign dq_fire = dqr_valid_r;
  assign dq_one_bank = dqr_one_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_read_r <= 1'b0;
    end else begin
      second_read_r <= dq_fire && dq_one_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dq_fire) begin
      second_cell_r <= dqr_pair_r.c1;
    end
  end

  assign rd_valid[RD_DQ0] = dq_fire;
  assign rd_cell[RD_DQ0] = dqr_pair_r.c0;
  assign rd_valid[RD_DQ1] = second_read_r || (dq_fire && dqr_pair_r.two && !dq_one_bank);
  assign rd_cell[RD_DQ1] = second_read_r ? second_cell_r : dqr_pair_r.c1;

  // spill reads wait a cycle in the queue so the pick can avoid their banks
  assign sp_fire = spq_valid_r[0] && spq_armed_r
      && !(rd_valid[RD_DQ0] && (rd_cell[RD_DQ0].bank == spq_cell_r[0].bank))
      && !(rd_valid[RD_DQ1] && (rd_cell[RD_DQ1].bank == spq_cell_r[0].bank))
      && !(hold_valid_r && (hold_cell_r.bank == spq_cell_r[0].bank));
  assign rd_valid[RD_SPILL] = sp_fire;
  assign rd_cell[RD_SPILL] = spq_cell_r[0];

  assign o_spr_ready = init_done_r && !spq_valid_r[SPILL_QUEUE_DEPTH-1];
  assign spr_fire = i_spr_valid && o_spr_ready;

  // an entry already queued in this cycle may issue from the head in the next
  always_comb begin
    spq_valid_nxt = spq_valid_r;
    for (int i = 0; i < SPILL_QUEUE_DEPTH; i++) begin
      spq_cell_nxt[i] = spq_cell_r[i];
    end
    if (sp_fire) begin
      for (int i = 0; i < SPILL_QUEUE_DEPTH - 1; i++) begin
        spq_valid_nxt[i] = spq_valid_r[i+1];
        spq_cell_nxt[i]  = spq_cell_r[i+1];
      end
      spq_valid_nxt[SPILL_QUEUE_DEPTH-1] = 1'b0;
    end
    spq_armed_nxt = spq_valid_nxt[0];
    spq_placed = 1'b0;
    for (int i = 0; i < SPILL_QUEUE_DEPTH; i++) begin
      if (spr_fire && !spq_placed && !spq_valid_nxt[i]) begin
        spq_valid_nxt[i] = 1'b1;
        spq_cell_nxt[i] = i_spr_cell;
        spq_placed = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spq_valid_r <= '0;
      spq_armed_r <= 1'b0;
    end else begin
      spq_valid_r <= spq_valid_nxt;
      spq_armed_r <= spq_armed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SPILL_QUEUE_DEPTH; i++) begin
      spq_cell_r[i] <= spq_cell_nxt[i];
    end
  end

  // early pick for the next cycle
  always_comb begin
    excluded = wb_next;
    for (int i = 0; i < SPILL_QUEUE_DEPTH; i++) begin
      if (spq_valid_r[i]) begin
        excluded[spq_cell_r[i].bank[BW-1:0]] = 1'b1;
      end
    end
  end

  assign eligible = head_valid & ~excluded;

  sht_cellbuf_pick #(
      .NUM_BANKS(NUM_BANKS)
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_eligible   (eligible),
      .i_has_free   (has_rows),
      .o_cand_valid (cand_valid),
      .o_cand_bank  (cand_bank),
      .o_cand_onehot(cand_onehot),
      .o_one_bank_ok(one_bank_ok)
  );

  // a candidate picked while its bank took a cell may have run dry since
  always_comb begin
    for (int k = 0; k < NUM_CANDS; k++) begin
      cand_head[k] = |(cand_onehot[k] & head_valid);
    end
    one_bank_second = |(cand_onehot[0] & second_valid & ~wb_next);
  end

  // late select drops the banks read this cycle
  sht_cellbuf_sel u_sel (
      .i_cand_valid     (cand_valid),
      .i_cand_bank      (cand_bank),
      .i_cand_head      (cand_head),
      .i_one_bank_ok    (one_bank_ok),
      .i_one_bank_second(one_bank_second),
      .i_read0_valid    (rd_valid[RD_DQ0]),
      .i_read0_bank     (rd_cell[RD_DQ0].bank),
      .i_read1_valid    (dq_fire && dqr_pair_r.two),
      .i_read1_bank     (dqr_pair_r.c1.bank),
      .i_read2_valid    (second_read_r),
      .i_read2_bank     (second_cell_r.bank),
      .i_hold_busy      (hold_valid_r),
      .i_open           (init_done_r),
      .i_turn           (turn_r),
      .i_single_wait    (single_wait_r),
      .i_inw_valid      (i_inw_valid),
      .i_inw_two        (i_inw_two),
      .i_rfw_mate_valid (i_rfw_mate_valid),
      .i_rfw_mate_bank  (i_rfw_mate.bank),
      .o_inw_ready      (inw_ready),
      .o_rfw_ready      (rfw_ready),
      .o_inw_slot0      (inw_slot0),
      .o_inw_slot1      (inw_slot1),
      .o_inw_one_bank   (inw_one_bank),
      .o_rfw_slot       (rfw_slot)
  );

  assign o_inw_ready = inw_ready;
  assign o_rfw_ready = rfw_ready;
  assign inw_fire = i_inw_valid && inw_ready;
  assign rfw_fire = i_rfw_valid && rfw_ready;

  // cells taken, rows from the live heads
  always_comb begin
    pick_c0  = '0;
    pick_c1  = '0;
    pick_rfw = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (sel_in0[b]) begin
        pick_c0 = '{bank: bank_t'(b), row: head_row[b]};
      end
      if (sel_in1[b]) begin
        pick_c1 = '{bank: bank_t'(b), row: head_row[b]};
      end
      if (sel_rfw[b]) begin
        pick_rfw = '{bank: bank_t'(b), row: head_row[b]};
      end
      if (inw_one_bank && sel_in0[b]) begin
        pick_c1 = '{bank: bank_t'(b), row: second_row[b]};
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      sel_in0[b] = 1'b0;
      sel_in1[b] = 1'b0;
      sel_rfw[b] = 1'b0;
      for (int k = 0; k < NUM_CANDS; k++) begin
        sel_in0[b] = sel_in0[b] | (inw_slot0[k] && cand_onehot[k][b]);
        sel_in1[b] = sel_in1[b] | (inw_slot1[k] && cand_onehot[k][b]);
        sel_rfw[b] = sel_rfw[b] | (rfw_fire && rfw_slot[k] && cand_onehot[k][b]);
      end
    end
  end

  // the last cell of a packet keeps its byte count
  assign inw_state_c0 = '{
          eop: i_inw_eop && !i_inw_two,
          last_bytes: (i_inw_eop && !i_inw_two) ? i_inw_last_bytes : '0,
          refcnt: i_inw_refcnt
      };
  assign inw_state_c1 = '{
          eop: i_inw_eop,
          last_bytes: i_inw_eop ? i_inw_last_bytes : '0,
          refcnt: i_inw_refcnt
      };

  assign alloc = sel_in0 | sel_in1 | sel_rfw;
  assign pop_two = inw_one_bank ? sel_in0 : '0;
  assign alloc_cells = (inw_fire ? (i_inw_two ? 2'd2 : 2'd1) : 2'd0) + {1'b0, rfw_fire};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inw_fire_r <= 1'b0;
      link_wb_r  <= 1'b0;
    end else begin
      inw_fire_r <= inw_fire;
      link_wb_r  <= inw_fire && !i_inw_sop;
    end
  end

  // inw_pair_r keeps the last pair, the link source of the next beat
  always_ff @(posedge i_clk) begin
    if (inw_fire && i_rst_n) begin
      inw_pair_r <= '{two: i_inw_two, c1: i_inw_two ? pick_c1 : '0, c0: pick_c0};
      link_wb_cell_r <= inw_pair_r.c0;
    end
    if (rfw_fire && i_rst_n) begin
      rfw_cell_r <= pick_rfw;
    end
  end

  assign o_inw_pair_valid = inw_fire_r;
  assign o_inw_pair = inw_pair_r;
  assign o_rfw_cell = rfw_cell_r;

  // the second cell of a one-bank pair is written in the next cycle, which is kept free for it:
  // dequeue reads wait, the spill read yields, and such a pair is only taken with no count
  // write-back due, so the cell has landed before its pair can be read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= inw_one_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inw_one_bank) begin
      hold_cell_r  <= pick_c1;
      hold_data_r  <= i_inw_data[BEAT_DATA_W-1:CELL_DATA_W];
      hold_state_r <= inw_state_c1;
    end
  end

  // commit link writes yield to the ingress link of the same bank
  assign lnk_fire = lnk_valid_r && !(link_wb_r && (link_wb_cell_r.bank == lnk_cell_r.bank));
  assign o_lnk_ready = init_done_r && (!lnk_valid_r || lnk_fire);
  assign lnk_accept = i_lnk_valid && o_lnk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lnk_valid_r <= 1'b0;
    end else begin
      lnk_valid_r <= lnk_accept || (lnk_valid_r && !lnk_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (lnk_accept) begin
      lnk_cell_r <= i_lnk_pair.c0;
      lnk_next_r <= i_lnk_next;
    end
  end

  // a free waits for a cycle in which its bank has no link read and no count push
  assign rff_fire = rff_valid_r && !push_busy[rff_cell_r.bank[BW-1:0]]
      && !(rd_valid[RD_DQ0] && (rd_cell[RD_DQ0].bank == rff_cell_r.bank))
      && !(rd_valid[RD_SPILL] && (rd_cell[RD_SPILL].bank == rff_cell_r.bank));
  assign o_rff_ready = init_done_r && (!rff_valid_r || rff_fire);
  assign rff_accept = i_rff_valid && o_rff_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rff_valid_r <= 1'b0;
      rff_fire_r  <= 1'b0;
    end else begin
      rff_valid_r <= rff_accept || (rff_valid_r && !rff_fire);
      rff_fire_r  <= rff_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rff_accept) begin
      rff_cell_r <= i_rff_cell;
    end
    if (rff_fire) begin
      rff_bank_r <= rff_cell_r.bank;
    end
  end

  assign o_rff_next_valid = rff_fire_r;
  assign o_rff_next = link_rdata[rff_bank_r[BW-1:0]];

  // banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_RD_PORTS-1:0] rd_hit;
    row_t rd_row;
    logic hold_here;
    logic write;
    logic data_en;
    row_t data_addr;
    logic [CELL_DATA_W-1:0] data_wdata;
    logic link_re;
    logic rff_here;
    row_t link_raddr;
    logic link_wb_here;
    logic lnk_here;
    logic link_we;
    row_t link_waddr;
    pair_t link_wdata;

    always_comb begin
      rd_row = '0;
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        rd_hit[p] = rd_valid[p] && (rd_cell[p].bank == bank_t'(b));
        if (rd_hit[p]) begin
          rd_row = rd_cell[p].row;
        end
      end
    end

    assign hold_here = hold_valid_r && (hold_cell_r.bank == bank_t'(b));
    assign write = alloc[b] || hold_here;
    assign data_en = write || (|rd_hit);
    assign data_addr = (|rd_hit) ? rd_row : (hold_here ? hold_cell_r.row : head_row[b]);

    always_comb begin
      if (sel_in0[b]) begin
        data_wdata = i_inw_data[CELL_DATA_W-1:0];
      end else if (sel_in1[b]) begin
        data_wdata = i_inw_data[BEAT_DATA_W-1:CELL_DATA_W];
      end else if (hold_here) begin
        data_wdata = hold_data_r;
      end else begin
        data_wdata = i_rfw_data;
      end
    end

    sht_ram_sp #(
        .DEPTH(BANK_ROWS),
        .WIDTH(CELL_DATA_W)
    ) u_data_ram (
        .i_clk  (i_clk),
        .i_en   (data_en),
        .i_we   (write),
        .i_addr (data_addr[RW-1:0]),
        .i_wdata(data_wdata),
        .o_rdata(data_rdata[b])
    );

    // link of a pair, written a cycle after the next beat or at refill commit
    assign rff_here = rff_fire && (rff_cell_r.bank == bank_t'(b));
    assign link_re = rd_hit[RD_DQ0] || rd_hit[RD_SPILL] || rff_here;
    assign link_raddr = rd_hit[RD_SPILL] ? rd_cell[RD_SPILL].row
        : rd_hit[RD_DQ0] ? rd_cell[RD_DQ0].row : rff_cell_r.row;
    assign link_wb_here = link_wb_r && (link_wb_cell_r.bank == bank_t'(b));
    assign lnk_here = lnk_fire && (lnk_cell_r.bank == bank_t'(b));
    assign link_we = link_wb_here || lnk_here;
    assign link_waddr = link_wb_here ? link_wb_cell_r.row : lnk_cell_r.row;
    assign link_wdata = link_wb_here ? inw_pair_r : lnk_next_r;

    sht_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH($bits(pair_t))
    ) u_link_ram (
        .i_clk  (i_clk),
        .i_re   (link_re),
        .i_raddr(link_raddr[RW-1:0]),
        .o_rdata(link_rdata[b]),
        .i_we   (link_we),
        .i_waddr(link_waddr[RW-1:0]),
        .i_wdata(link_wdata)
    );

    // count word of each written cell
    always_comb begin
      if (sel_in0[b]) begin
        count_set_state[b] = inw_state_c0;
      end else if (sel_in1[b]) begin
        count_set_state[b] = inw_state_c1;
      end else if (hold_here) begin
        count_set_state[b] = hold_state_r;
      end else begin
        count_set_state[b] = '{eop: 1'b0, last_bytes: '0, refcnt: refcnt_t'(1)};
      end
    end

    assign count_set[b] = write;
    assign count_set_row[b] = hold_here ? hold_cell_r.row : head_row[b];

`ifndef SYNTHESIS
    a_one_data_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        {rd_hit, sel_in0[b], sel_in1[b], sel_rfw[b], hold_here}
    ) <= 1)
    else $error("sht_cellbuf: bank %0d sees two data accesses", b);
    a_one_link_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(link_wb_here && lnk_here))
    else $error("sht_cellbuf: bank %0d sees two link writes", b);
    a_one_link_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        {rd_hit[RD_DQ0], rd_hit[RD_SPILL], rff_here}
    ) <= 1);
`endif
  end

  sht_cellfree #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_free (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pop         (alloc),
      .i_pop_two     (pop_two),
      .i_alloc_cells (alloc_cells),
      .o_has_rows    (has_rows),
      .o_head_valid  (head_valid),
      .o_second_valid(second_valid),
      .o_head_row    (head_row),
      .o_second_row  (second_row),
      .i_set         (count_set),
      .i_set_row     (count_set_row),
      .i_set_state   (count_set_state),
      .i_rd_valid    (rd_valid),
      .i_rd_cell     (rd_cell),
      .o_rd_state    (rd_state),
      .i_rel_valid   (rff_fire),
      .i_rel_cell    (rff_cell_r),
      .o_push_busy   (push_busy),
      .o_wb_next     (wb_next),
      .o_free_cells  (o_free_cells)
  );

  // read return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_s1_valid_r <= 1'b0;
      sp_s1_valid_r <= 1'b0;
      dqd_valid_r   <= 1'b0;
      spd_valid_r   <= 1'b0;
      init_done_r   <= 1'b0;
    end else begin
      dq_s1_valid_r <= dq_fire;
      sp_s1_valid_r <= sp_fire;
      dqd_valid_r   <= dq_s1_valid_r;
      spd_valid_r   <= sp_s1_valid_r;
      init_done_r   <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    dq_s1_tag_r <= dqr_tag_r;
    dq_s1_two_r <= dqr_pair_r.two;
    dq_s1_one_bank_r <= dq_one_bank;
    dq_s1_bank0_r <= dqr_pair_r.c0.bank;
    dq_s1_bank1_r <= dqr_pair_r.c1.bank;
    sp_s1_bank_r <= spq_cell_r[0].bank;

    dqd_tag_r <= dq_s1_tag_r;
    dqd_low_r <= data_rdata[dq_s1_bank0_r[BW-1:0]];
    dqd_high_r <= (dq_s1_two_r && !dq_s1_one_bank_r) ? data_rdata[dq_s1_bank1_r[BW-1:0]] : '0;
    dqd_high_late_r <= dq_s1_two_r && dq_s1_one_bank_r;
    dqd_high_bank_r <= dq_s1_bank1_r;

    spd_data_r <= data_rdata[sp_s1_bank_r[BW-1:0]];
    spd_next_r <= link_rdata[sp_s1_bank_r[BW-1:0]];
    spd_eop_r <= rd_state[RD_SPILL].eop;
    spd_last_bytes_r <= rd_state[RD_SPILL].last_bytes;
  end

  // the second cell of a one-bank pair leaves its ram in the return cycle
  assign o_dqd_valid = dqd_valid_r;
  assign o_dqd_data = {
    dqd_high_late_r ? data_rdata[dqd_high_bank_r[BW-1:0]] : dqd_high_r, dqd_low_r
  };
  assign o_dqd_tag = dqd_tag_r;

  // the link leaves its ram a cycle ahead of the data, so a packet reads every two cycles
  assign o_dql_valid = dq_s1_valid_r;
  assign o_dql_next = link_rdata[dq_s1_bank0_r[BW-1:0]];
  assign o_spd_valid = spd_valid_r;
  assign o_spd_data = spd_data_r;
  assign o_spd_meta = '{next: spd_next_r, eop: spd_eop_r, last_bytes: spd_last_bytes_r};
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_read_wait_only_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rst_n && $past(
      i_rst_n
  ) && init_done_r && !o_dqr_ready) |-> $past(
      dq_accept && i_dqr_pair.two && (i_dqr_pair.c0.bank == i_dqr_pair.c1.bank)
  ) || (one_bank_ok && turn_r))
  else $error("sht_cellbuf: dequeue read held off");
  a_one_bank_pair_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inw_one_bank |-> turn_r && !dqr_ready)
  else $error("sht_cellbuf: one-bank ingress pair taken with the dequeue ready");
  a_hold_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> !dqr_valid_r)
  else $error("sht_cellbuf: read executes beside the second cell of a one-bank pair");
  a_hold_bank_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_valid_r |-> !(rd_valid[RD_DQ1] && (rd_cell[RD_DQ1].bank == hold_cell_r.bank)))
  else $error("sht_cellbuf: second cell of a one-bank pair meets an access");
  a_hold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> !inw_fire && !rfw_fire);
  a_pair_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_inw_pair_valid && o_inw_pair.two) |-> (o_inw_pair.c0 != o_inw_pair.c1));
  a_refill_avoids_mate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rfw_fire && i_rfw_mate_valid) |-> (pick_rfw.bank != i_rfw_mate.bank)
      || ($countones(
      u_sel.alive
  ) == 1))
  else $error("sht_cellbuf: refill cell placed in its mate's bank beside another survivor");
  // packet sequence seen by the link logic
  logic pkt_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_open_r <= 1'b0;
    end else if (inw_fire) begin
      pkt_open_r <= !i_inw_eop;
    end
  end

  a_link_landed_dq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid[RD_DQ0] |-> !(link_wb_r && (rd_cell[RD_DQ0] == link_wb_cell_r))
      && !(pkt_open_r && (rd_cell[RD_DQ0] == inw_pair_r.c0))
      && !(lnk_valid_r && (rd_cell[RD_DQ0] == lnk_cell_r)))
  else $error("sht_cellbuf: read of pair %h before its link landed", rd_cell[RD_DQ0]);
  a_link_landed_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid[RD_SPILL] |-> !(link_wb_r && (rd_cell[RD_SPILL] == link_wb_cell_r))
      && !(pkt_open_r && (rd_cell[RD_SPILL] == inw_pair_r.c0))
      && !(lnk_valid_r && (rd_cell[RD_SPILL] == lnk_cell_r)));
  a_sop_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_inw_valid) |-> (i_inw_sop == !pkt_open_r))
  else $error("sht_cellbuf: beat breaks the packet sequence");
  a_inw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_inw_valid && !o_inw_ready) |=> i_inw_valid && $stable(
      i_inw_two
  ));
  a_rfw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_rfw_valid && !o_rfw_ready) |=> i_rfw_valid);
  a_spr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_spr_valid && !o_spr_ready) |=> i_spr_valid && $stable(
      i_spr_cell
  ));
  a_lnk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_lnk_valid && !o_lnk_ready) |=> i_lnk_valid && $stable(
      i_lnk_pair
  ));
  a_rff_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_rff_valid && !o_rff_ready) |=> i_rff_valid && $stable(
      i_rff_cell
  ));
  a_spill_queue_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((spq_valid_r >> 1) & ~spq_valid_r) == '0);
  a_write_alloc_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      alloc
  ) + (inw_one_bank ? 1 : 0) == int'(alloc_cells));
`endif

endmodule
